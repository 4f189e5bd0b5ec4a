Sangamon-MEE interface specification
====================================

Sangamon-MEE sits between the last-level cache's memory port and one DDR5
controller. The cache talks to its AXI4 slave port, the controller to its AXI4
master port, software to its APB4 registers, and the security processor to its
write-only key port. Everything runs on one clock ``clk`` with one synchronous,
active-low reset ``rst_n``. This document is the contract for integrators and
for verification: every number and rule a testbench needs is given here once.

Every request is cut into 64-byte lines, and a line is the unit of everything
below. Each line is handled in the mode of its key ID, which rides in AxUSER:

* bypass: the line passes through unchanged, strobes included;
* XTS: the line is one AES-256-XTS data unit;
* integrity (GCM): the line is one AES-256-GCM message with a 56-bit tag,
  protected against replay by a counter tree.

Top-level parameters
--------------------

=============  =======  =========  ===============================================
Parameter      Default  Range      Meaning
=============  =======  =========  ===============================================
``NUM_KEYS``   128      16 to 128  Key IDs 0 to NUM_KEYS-1 exist
``NUM_TRK``    128      32 to 128  Line transactions in flight in the tracker
``META_KB``    64       16 to 64   Metadata cache capacity in KiB, a power of two
=============  =======  =========  ===============================================

Ports
-----

All ports are sampled on the rising edge of ``clk``. Widths use the package
constants: addresses are 40 bits, data 512 bits.

Cache side (AXI4 slave)
~~~~~~~~~~~~~~~~~~~~~~~

===================  ====  =====  =================================================
Signal               Dir   Width  Use
===================  ====  =====  =================================================
``s_axi_awid``       in    16     write ID
``s_axi_awaddr``     in    40     byte address
``s_axi_awlen``      in    8      beats minus one
``s_axi_awsize``     in    3      must be 6 (64 bytes)
``s_axi_awburst``    in    2      INCR or WRAP
``s_axi_awlock``     in    1      must be 0
``s_axi_awuser``     in    7      key ID
``s_axi_awvalid``    in    1
``s_axi_awready``    out   1
``s_axi_wdata``      in    512    byte k on bits 8k+7 to 8k
``s_axi_wstrb``      in    64
``s_axi_wlast``      in    1
``s_axi_wuser``      in    1      poison from the cache, carried to DRAM
``s_axi_wvalid``     in    1
``s_axi_wready``     out   1
``s_axi_bid``        out   16
``s_axi_bresp``      out   2      OKAY or SLVERR
``s_axi_bvalid``     out   1
``s_axi_bready``     in    1
``s_axi_arid``       in    16
``s_axi_araddr``     in    40
``s_axi_arlen``      in    8
``s_axi_arsize``     in    3
``s_axi_arburst``    in    2
``s_axi_arlock``     in    1
``s_axi_aruser``     in    7      key ID
``s_axi_arvalid``    in    1
``s_axi_arready``    out   1
``s_axi_rid``        out   16
``s_axi_rdata``      out   512
``s_axi_rresp``      out   2      OKAY or SLVERR, per beat
``s_axi_rlast``      out   1
``s_axi_ruser``      out   1      poison: the beat's data must not be used
``s_axi_rvalid``     out   1
``s_axi_rready``     in    1
===================  ====  =====  =================================================

Controller side (AXI4 master)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every access is one 64-byte beat: AxLEN 0, AxSIZE 6, AxBURST INCR, WLAST 1,
and AxADDR a multiple of 64. IDs are 9 bits, ``{class, index}``, where the
2-bit class is 0 for data lines, 1 for metadata misses, 2 for eviction walks
and 3 for re-encryption and region build. The controller may return
responses in any order across IDs.

===================  ====  =====  =================================================
Signal               Dir   Width  Use
===================  ====  =====  =================================================
``m_axi_awid``       out   9
``m_axi_awaddr``     out   40
``m_axi_awlen``      out   8      always 0
``m_axi_awsize``     out   3      always 6
``m_axi_awburst``    out   2      always INCR
``m_axi_awvalid``    out   1
``m_axi_awready``    in    1
``m_axi_wdata``      out   512
``m_axi_wstrb``      out   64     all ones, except bypass partial writes and MAC lines
``m_axi_wlast``      out   1      always 1
``m_axi_wuser``      out   1      poison, passed from ``s_axi_wuser``
``m_axi_wvalid``     out   1
``m_axi_wready``     in    1
``m_axi_bid``        in    9
``m_axi_bresp``      in    2
``m_axi_bvalid``     in    1
``m_axi_bready``     out   1
``m_axi_arid``       out   9
``m_axi_araddr``     out   40
``m_axi_arlen``      out   8      always 0
``m_axi_arsize``     out   3      always 6
``m_axi_arburst``    out   2      always INCR
``m_axi_arvalid``    out   1
``m_axi_arready``    in    1
``m_axi_rid``        in    9
``m_axi_rdata``      in    512
``m_axi_rresp``      in    2      anything but OKAY fails the line
``m_axi_rlast``      in    1      ignored (single beats)
``m_axi_ruser``      in    1      controller poison, fails the line
``m_axi_rvalid``     in    1
``m_axi_rready``     out   1
===================  ====  =====  =================================================

At most 96 reads are outstanding on the master port. A read holds its slot
from its AR handshake to its R handshake. A granted read that finds every
slot taken waits in the AR queue, and ARVALID rises in the clock after an R
handshake frees a slot. While metadata reads can happen (a key ID is in GCM
mode, or a region build or re-encryption runs), data reads are also counted
from their grant, and at most 88 of them may be granted and not yet
answered, so the remaining 8 slots are always free for metadata. Otherwise
data lines may use all 96. When metadata reads become possible while more
than 88 data reads are in flight, those reads complete normally and no new
data read is granted while 88 or more are in flight. A metadata read
therefore never waits for a slot longer than the data reads above 88 take to
return. ``m_axi_rready`` and ``m_axi_bready`` are high whenever the engine
runs.

Registers (APB4) and interrupt
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

===================  ====  =====  =================================================
Signal               Dir   Width  Use
===================  ====  =====  =================================================
``apb_paddr``        in    12     byte offset, word aligned
``apb_psel``         in    1
``apb_penable``      in    1
``apb_pwrite``       in    1
``apb_pwdata``       in    32
``apb_pstrb``        in    4      byte enables of a write
``apb_pprot``        in    3      ignored
``apb_pready``       out   1      low while the engine does not run
``apb_prdata``       out   32
``apb_pslverr``      out   1      unmapped offset or refused write
``irq``              out   1      level, registered
===================  ====  =====  =================================================

Key port
~~~~~~~~

===================  ====  =====  =================================================
Signal               Dir   Width  Use
===================  ====  =====  =================================================
``kp_valid``         in    1      command valid
``kp_ready``         out   1      command accepted when both are high
``kp_cmd``           in    3      command
``kp_keyid``         in    7      key ID of COMMIT and ZEROIZE
``kp_mode``          in    2      mode of COMMIT
``kp_key``           in    256    key byte k on bits 8k+7 to 8k
``kp_rsp_valid``     out   1      one-cycle pulse per accepted command
``kp_rsp_status``    out   3      status, valid with ``kp_rsp_valid``
===================  ====  =====  =================================================

Reset and start-up
------------------

One reset covers the whole engine. From the first rising edge of ``clk`` at
which ``rst_n`` is low, and afterwards until the engine runs, no ready on any
port is high and no valid is driven. After ``rst_n`` rises the engine clears
its key storage, one key ID per clock, and then starts to run. The first
cycle in which any ready may be high comes at most 512 cycles after reset ends
(``SME_STATUS.RUN`` reads 1 from then on). A request in that first cycle is
handled normally.

A write burst whose B was sent before the reset may be lost if the
controller had not yet accepted its lines, because writes are posted (see
"Ordering and collisions"). Reset also loses every key, so lines written
under XTS or GCM before a reset cannot be read back after it anyway.

Reset leaves every key ID unprogrammed (mode off), the internal key zero, the
region registers zero and disabled, the region not built, the metadata cache
empty, the error log empty and the statistics zero. Key material is never
readable, so a reset is the same as a zeroize of everything.

Integration rule. ``rst_n`` must also reset the AXI port logic of both
neighbours: the cache's master port and the controller's slave port discard
every outstanding transfer, and neither completes a transfer that began before
the reset. Otherwise a write address accepted by the controller before the
reset would be paired with the first write data after it, shifting every later
write by one line. The testbench's cache and DRAM models follow this rule.

Modes and key IDs
-----------------

Each key ID has a mode. Modes are encoded as 0 off (unprogrammed or
zeroized), 1 bypass, 2 XTS, 3 integrity (GCM).

Regions
~~~~~~~

The protected region is one naturally aligned power-of-two range of 1 GiB to
16 GiB (``SME_PROT_BASE``, ``SME_PROT_SIZE``). The metadata carve-out starts at
``SME_META_BASE``, which is aligned to a quarter of the region size, and spans
a quarter of the region size. It must not overlap the region. Metadata uses
about 14.3 % of the region, so the carve-out's upper part is unused. Both
exist only while ``SME_REGION_CTRL.ENABLE`` is 1; otherwise all of memory is
plain.

Checks at the slave port
~~~~~~~~~~~~~~~~~~~~~~~~

Every burst is checked once, when its AR or AW is accepted, against the mode
and region state of that moment, and the whole burst runs under that state. A
burst that fails a check is refused: each of its beats gets SLVERR, nothing
reaches DRAM, and for writes all W beats are still accepted and discarded.
The checks, in order of precedence:

#. Key ID at or above ``NUM_KEYS``, or its mode is off.
#. Shape: AxBURST FIXED or reserved, AxSIZE other than 6, AxLOCK 1, an INCR
   burst that crosses a 4 KiB boundary, or a WRAP burst whose AxLEN is not 1,
   3, 7 or 15 or whose address is not 64-byte aligned.
#. Area: the start address lies in the metadata carve-out (any mode), a GCM
   key ID addresses outside the protected region, or a bypass or XTS key ID
   addresses inside it.
#. Lockdown: integrity mode is locked down and the key ID is in GCM mode.

Since a burst never crosses 4 KiB and both ranges are aligned far above
that, the start address classifies the whole burst. An unaligned INCR start
address is legal: the burst covers the aligned lines it touches, and the
first line's lanes below the start offset are governed by the strobes (writes)
or returned as stored (reads).

Lines of a burst
~~~~~~~~~~~~~~~~

A burst of AxLEN+1 beats becomes AxLEN+1 lines: consecutive lines for INCR,
and for WRAP lines that wrap inside the (AxLEN+1)·64-byte aligned window. Each
beat carries exactly one line. Reads return one R beat per line, RLAST on the
last. Writes return one B per burst.

WLAST is checked against AxLEN. Beats are always counted by AxLEN. From the
first beat whose WLAST disagrees with that count, that beat and every later
beat of the burst are discarded. Earlier beats are written. The burst's B is
SLVERR, and one error-log entry of class PROTOCOL names the line of the first
bad beat. The entry carries the burst's key ID.

Bypass
~~~~~~

The line goes to DRAM with its own strobes and poison, and a read returns the
DRAM line unchanged.

XTS
~~~

Each line is one AES-256-XTS data unit of 64 bytes (IEEE 1619, four full
blocks, no stealing). The 32-byte data key and the 32-byte tweak key of the
key ID form the 64-byte XTS key, data key first. The tweak is the line's byte
address as a 128-bit little-endian integer: tweak byte k holds address bits
8k+7 to 8k, and bytes 5 to 15 are zero. With this encoding OpenSSL's
``EVP_aes_256_xts`` with the line's address as IV gives exactly the DRAM
contents.

XTS always moves whole lines. A write with all 64 strobes set is encrypted and
written. A write with any strobe clear is a read-modify-write: the line is
read and decrypted, the written bytes are merged under the strobes, and the
whole line is encrypted and written. If that read fails (controller poison or
an error response), nothing is written, the burst's B is SLVERR, and the
failure is logged with its class.

XTS gives no integrity. A line written under one key ID and read under another
returns whatever the reader's key decrypts, with OKAY.

Integrity (GCM)
~~~~~~~~~~~~~~~

Each line is one AES-256-GCM message under its key ID's data key.

* Line index: (line address − region base) / 64, 28 bits.
* IV, 96 bits, big-endian: line index (28 bits), major counter (58 bits),
  minor counter (6 bits), four zero bits. IV byte 0 holds index bits 27 to 20.
* AAD, 16 bytes: the line's byte address as a 64-bit big-endian integer,
  the key ID as one byte, then seven zero bytes.
* Plaintext 64 bytes, ciphertext 64 bytes. The tag is the first 7 bytes (56
  bits) of the GCM tag.

A line whose counter is zero (major 0 and minor 0) has never been written
since the region was built. It reads as 64 zero bytes with OKAY and no tag
check. Minor 0 under a nonzero major is an ordinary counter: the
re-encryption that set that major wrote the line and its tag, as encrypted
zeros under the overflowing write's key ID if it had never been written.

A write first takes the next minor counter of its line (after the read of a
read-modify-write has passed its check), then writes the ciphertext and
stores the tag and its own key ID in the line's MAC slot. When the minor
counter would pass 63, the page is re-encrypted under major + 1 with every
minor 0, and the write's data becomes its line's minor-0 content, encrypted
under the write's own key ID, which is recorded in its slot. Hammering one
line therefore re-encrypts its page once every 64 writes.

Every other line of the page is checked under the key ID recorded in its MAC
slot at its old counter and re-encrypted under that key ID at major + 1,
minor 0. A line that was never written (counter zero) becomes the encryption
of 64 zero bytes under the overflowing write's key ID, which its slot then
records. The failures of this re-encryption are listed under "Errors". Each
overflowing page counts once in SME_STAT_REKEYS, also when a second line of
the page overflows before the page is done. That line is re-encrypted with the
page, and its write then takes minor 1.

A read checks the tag before any data leaves. A mismatch, a nonzero reserved
bit or a recorded key ID other than the reader's fails the line.

Metadata
--------

Layout
~~~~~~

The carve-out holds, from its base: the MAC lines (region size / 8 bytes),
the counter lines (region size / 64) and the tree levels, lowest first. For a
data line with index L and page P = L / 64:

* its MAC line is at ``META_BASE + (L / 8) · 64``, slot ``L mod 8``;
* its counter line is at ``META_BASE + R/8 + P · 64`` (R is the region size);
* tree level 1 starts right after the counter lines, and level k+1 right after
  level k. Node i of level k covers entries 8i to 8i+7 of level k−1 (level 0
  is the counter lines), and the version of entry j is held in slot j mod 8 of
  node j / 8.

The number of node levels is the smallest n with pages / 8ⁿ ≤ 64: four for 1
GiB and six for 16 GiB. The engine keeps the versions of the top level's nodes
(at most 64) on chip, as the root.

===================  ======================================================
Line                 Contents (bit positions within the 512-bit line)
===================  ======================================================
MAC line             8 slots of 64 bits, slot s at bits 64s+63 to 64s: tag
                     bits 55 to 0 (tag byte k at bits 8k+7 to 8k), key ID
                     at bits 62 to 56, bit 63 reserved (zero)
Counter line         minor i at bits 6i+5 to 6i (i = 0 to 63), major at
                     bits 441 to 384, bits 455 to 442 reserved (zero), tag
                     at bits 511 to 456
Tree node            version j at bits 56j+55 to 56j (j = 0 to 7), bits 455
                     to 448 reserved (zero), tag at bits 511 to 456
===================  ======================================================

Prefetch
~~~~~~~~

The engine fetches counter lines ahead of a sequential stream of pages. When
a request's counter lookup is the first use of its counter line and the page
before it was looked up recently, the counter lines of the next two pages are
fetched and checked with their tree walks, as a demand miss would do. At the
ports this shows only as extra DRAM reads of counter lines and tree nodes in
the carve-out, never past the region's last page. A prefetched line is clean,
so an unused one is never written back.

No prefetch starts in lockdown, while no key ID is in GCM mode, or while a
region build or an internal-key commit is pending, and the build and the
commit wait until every walk and metadata fetch has finished. A prefetched
line that fails its check or comes back poisoned before any request needs it
gives no log entry and no lockdown. The first request that needs the line
then fetches it again, and that fetch fails and logs as usual. If requests
already wait for the line, its failure is logged once and fails them, like a
demand fetch.

Metadata tags
~~~~~~~~~~~~~

Counter lines and tree nodes carry an AES-256-GCM tag under the internal key,
cut to its first 7 bytes, with an empty plaintext:

* IV, 96 bits, big-endian: the line's byte address bits 39 to 6 (34 bits),
  its version in its parent (56 bits), six zero bits;
* AAD: the whole 64-byte line with the tag field (bytes 57 to 63) zero.

Versions start at 0 when the region is built and only ever increase. MAC lines
carry no tag of their own.

Region build
~~~~~~~~~~~~

A build writes every counter line and tree node with zero content and a valid
tag under version 0, then clears the on-chip top and marks the region built.
MAC lines and data lines are not written. Before its first write, the build
lets running evictions and metadata writes finish, then invalidates the whole
metadata cache and its write-back buffer without writing them back, because
their contents belong to the previous build. GCM mode cannot be committed
before the build has finished.

Software starts a build by writing 3 (``BUILD`` and ``ENABLE``) to
``SME_REGION_CTRL``. A BUILD write without ``ENABLE`` = 1 is refused with
PSLVERR and changes nothing. A BUILD write is refused in the same way unless
the internal key has been committed since the last build started and no
COMMIT_INTERNAL accepted before the write's setup cycle is still executing. An accepted build clears
``SME_STATUS.BUILT`` and sets ``BUILDING`` from the next cycle. When the last
counter line and node have their DRAM B, ``BUILDING`` clears and ``BUILT``
sets, unless a build write failed (see "Errors"). While a build runs or any
key ID is in GCM mode, every write to ``SME_REGION_CTRL`` is refused
with PSLVERR, so the region cannot move under protected data. Clearing
``ENABLE`` clears ``BUILT``. A COMMIT_INTERNAL during a build answers
IN_USE. A key command accepted in the setup or access cycle of an accepted
BUILD write counts as during the build: COMMIT_INTERNAL answers IN_USE and a
COMMIT to GCM answers NOT_BUILT.

A REGION_CTRL write is decided in its setup cycle. A GCM COMMIT accepted
before that cycle counts as a key ID in GCM mode until it responds. A GCM
COMMIT accepted in that cycle or in the write's access cycle is not seen by
the write, and answers NOT_BUILT after its drain if the write cleared
``ENABLE``.

The counter lines and the tree levels form one contiguous range of the
carve-out, and the build writes it from its first line up, at most one line
per clock. That is 299,584 lines for 1 GiB, 599,184 for 2 GiB and 4,793,488
for 16 GiB. With a controller that accepts a write every clock and no other
traffic, a 1 GiB build ends about 299,700 cycles after the BUILD write. Other
key IDs' traffic shares the master port and the AES data group with the build
and makes it longer.

Key port
--------

A command is accepted when ``kp_valid`` and ``kp_ready`` are both high.
``kp_ready`` is low while the engine does not run and while a command is
executing. Each accepted command ends with exactly one ``kp_rsp_valid`` pulse.

==========  =================  ======================================================
Code        Command            Effect
==========  =================  ======================================================
1           LOAD_DATA          staging data key := ``kp_key``
2           LOAD_TWEAK         staging tweak key := ``kp_key``
3           COMMIT             key ID ``kp_keyid`` takes mode ``kp_mode`` and the
                               staged keys
4           COMMIT_INTERNAL    internal key := staged data key
5           ZEROIZE            key ID ``kp_keyid``: key material zero, mode off
==========  =================  ======================================================

======  ===========  ==============================================================
Status  Name         Meaning
======  ===========  ==============================================================
0       OK           done
1       BAD_CMD      unknown command, or COMMIT with mode off
2       BAD_KEYID    key ID at or above ``NUM_KEYS``
3       NOT_STAGED   COMMIT to XTS without both halves loaded since the last commit,
                     COMMIT to GCM or COMMIT_INTERNAL without the data half
4       NOT_BUILT    COMMIT to GCM before the region is built
5       IN_USE       COMMIT_INTERNAL while a key ID is in GCM mode or a build runs
======  ===========  ==============================================================

A COMMIT or COMMIT_INTERNAL is checked in the order of the status table: key ID, then mode,
then staging, then build. Codes 0, 6 and 7 answer BAD_CMD. The staged halves
are zeroed after every COMMIT or COMMIT_INTERNAL, whatever its status. ZEROIZE
leaves them alone. A refused command changes nothing else.

XTS and GCM key IDs keep the data key, XTS key IDs also the tweak key, and GCM
key IDs also the GHASH powers of their data key. What a mode does not use is
stored as zeros. LOAD_DATA and LOAD_TWEAK respond in the cycle after they are
accepted. A COMMIT or ZEROIZE responds once its key ID has drained (see
below) and its key is expanded. With nothing to drain, a bypass COMMIT or a
ZEROIZE responds within 6 cycles, an XTS COMMIT within 17 and a GCM COMMIT
within 119 while no other key ID has traffic. A GCM COMMIT computes its hash key
on the AES mask lane, where other requests go first until it has waited 48
cycles. A COMMIT refused when it is accepted responds within 2 cycles,
without draining, and never counts as a key ID in GCM mode. Only the refusals
of a command that meets a region write (see "Region build") come after its
drain.

COMMIT_INTERNAL replaces the key of the whole metadata tree. It is refused
while any key ID is in GCM mode, and when it is accepted with the region
built, the region is no longer built and must be built again.

Keys under traffic
~~~~~~~~~~~~~~~~~~

A COMMIT or ZEROIZE of key ID K takes effect as follows:

#. The slave port finishes splitting any burst of K it has already accepted.
   It still takes an AR or AW of K into the two-entry input register of its
   channel, but such a burst is not accepted yet and waits there, so requests
   behind it wait as well.
#. Every line of K in the engine finishes, including any re-encryption that
   is queued or running, whatever key IDs its page holds. A page that
   overflows after this step is re-encrypted once the command has responded.
#. The new key material and mode are written and expanded.
#. The waiting bursts are accepted and checked against the new state, and the
   command responds.

So every burst runs entirely under the state of its acceptance, and no line
ever uses two keys. A burst of K whose AR or AW handshake is in the same
clock as the command runs under the old state. One whose handshake comes
later waits as in step 1. The new state is in place from the clock of the
response, so a burst accepted in that clock or later runs under it.
``kp_mode`` is ignored by every command but COMMIT. A burst accepted before the command completes under the
old key. A burst accepted after the response uses the new one.

Ordering and collisions
-----------------------

===============================================  =============================================
Requests that meet                               Outcome
===============================================  =============================================
Two writes to one 64-byte line                   Executed in the order of their W beats
A read and writes of one line                    See below
Read responses with one AXI ID                   In acceptance order of their lines
Read responses with different IDs                Order free, beats of bursts may interleave
B responses with one AXI ID                      In acceptance order of their bursts
Reads against writes of one ID                   Order free (AXI), except same-line order above
Key update against bursts of that key ID         As in "Keys under traffic"
Key update against other key IDs                 No effect on them
Write burst B                                    Sent once every line is in the engine's write
                                                 queue towards the controller, or refused. A
                                                 later read of the line still sees the write
DRAM write error on a posted line                Logged (DRAM_WRERR); the burst's B may already
                                                 have been sent
Minor overflow against other requests of the     Requests that have not taken a counter wait;
page                                             writes that have taken one finish first
Two key IDs writing one GCM line                 Each read checks against the last writer's key
                                                 ID; the other key ID gets SLVERR
===============================================  =============================================

A write line is accepted with its W beat, a read line with its burst's AR.
A read line returns the data of the last write to that line whose W beat was
accepted before the read's AR handshake, or of a write to that line whose W
beat was accepted after the AR handshake and before the read line's R beat.
Which of these it returns is free. Inside the engine, lines are ordered as
they enter the tracker, one read line and one write line per clock, and a
write line entering in the same clock as a read line of the same address
counts as older.

Errors
------

=====================================================  ==================================================
Case                                                   Outcome
=====================================================  ==================================================
Refused burst (see "Checks at the slave port")         SLVERR on every beat or on B, data zero,
                                                       poison 0, no DRAM access, no log entry,
                                                       even if its WLAST also disagrees
WLAST disagrees with AxLEN                             SLVERR on B, log PROTOCOL
Controller poison on a data line's read                SLVERR, poison 1, data zero, log DATA_POISON
Controller error response on a data line's read        SLVERR, poison 1, data zero, log DRAM_RDERR
Read-modify-write read fails                           write dropped, SLVERR on B, logged with the
                                                       read's class
Controller error response on a write                   log DRAM_WRERR
Controller error response on a metadata write-back     log META_WRERR at the metadata line, key ID 0
Controller error response on a region build write      the build still writes every line, then
                                                       ``BUILDING`` clears and ``BUILT`` stays 0 with
                                                       no log entry. A new internal key and a new
                                                       build are needed.
Data tag mismatch (GCM)                                SLVERR, poison 1, data zero, log DATA_TAG
Counter or tree tag mismatch                           SLVERR, poison 1 on every waiting line, log
                                                       CTR_TAG or NODE_TAG
Controller poison on a metadata line's read            same, log META_POISON
Controller error response on a metadata line's read    same, log DRAM_RDERR
Controller poison or error response on a line that     rewritten like a line failing its check (below),
re-encryption fetches                                  log DATA_POISON or DRAM_RDERR
Controller error response on a re-encryption write     log DRAM_WRERR, the line then fails its check
Write whose counter line or MAC line fails as above    write dropped, counter unchanged, SLVERR on B
Line failing its check during re-encryption, or whose  rewritten as 64 zero ciphertext bytes with an
recorded key ID is no longer in GCM mode               all-zero tag, so it keeps failing until it is
                                                       written again; log REKEY_TAG or REKEY_KEY, no
                                                       lockdown
Tag mismatch of any class (DATA_TAG, CTR_TAG,           GCM key IDs get SLVERR (refused) until reset.
NODE_TAG) with lockdown enabled, or EVICT_FAIL          Poison and DRAM errors never lock down
=====================================================  ==================================================

A burst with failed lines still returns every beat, each with its own response.
A failed fetch of a counter line, node or MAC line is logged once, with the
metadata line's address and key ID 0, however many requests were waiting on
it. A request that reaches the metadata cache after the failure has been
answered, such as a read still waiting for a tracker entry, fetches the line
again, and that fetch is logged too if it fails. A metadata line belongs to
no key ID, and one walk can serve requests of
several. A metadata line's fetch that returns both controller poison and an
error response is logged once, as META_POISON. A MAC line that holds only
some valid slots is written to DRAM with strobes on those slots' bytes only.
After a failed write-back, DRAM still holds the older metadata line while its
parent on chip has moved on, so the reads under that line fail their checks
once it is fetched again (SLVERR, poison 1, logged as a tag mismatch). A page
whose dirty counter line meets a write error therefore gives two entries: one
META_WRERR at the counter line when the B returns, and one CTR_TAG at the
counter line when a read of the page next fetches it.
A data line's read that returns both controller poison and an error response
is logged once, as DATA_POISON. A DRAM write error may come back after the
burst's B, which is then OKAY, or before it, which makes it SLVERR.
An error that comes back on the master port at least 4 cycles before the
burst's B is first offered makes it SLVERR, and one in the last 3 cycles
leaves it OKAY. If an earlier B waited for BREADY after the error came back,
either response can be given.

A line rewritten after a failed re-encryption keeps the key ID recorded in its
MAC slot. If the re-encryption's fetch of a MAC line fails, that fetch is
logged once (META_POISON, or DRAM_RDERR for an error response without
poison), every written line under the MAC line gets key ID 0, and those lines
make no entries of their own, apart from DRAM_WRERR if their rewrite fails.
The REKEY_TAG and REKEY_KEY entries of a re-encryption, and the DATA_POISON,
DRAM_RDERR and DRAM_WRERR entries of its own fetches and writes, carry the key
ID that the rewrite records in the line's MAC slot. A reserved bit set
in a slot fails the line with REKEY_TAG. A line whose key ID is no longer in
GCM mode is logged REKEY_KEY whatever its fetch returned. The entries of one
re-encryption reach the log in line order, and its DRAM_WRERR entries come
last.

Error log classes
~~~~~~~~~~~~~~~~~

=====  ============  ===========================================================
Class  Name          Logged for
=====  ============  ===========================================================
1      PROTOCOL      WLAST that disagrees with AxLEN
2      DATA_TAG      data line tag mismatch, reserved bit, or foreign key ID
3      CTR_TAG       counter line tag mismatch or reserved bit
4      NODE_TAG      tree node tag mismatch or reserved bit
5      DATA_POISON   controller poison on a data line
6      META_POISON   controller poison on a metadata line
7      DRAM_RDERR    controller error response on a read
8      DRAM_WRERR    controller error response on a write
9      REKEY_TAG     line that failed its check during re-encryption
10     REKEY_KEY     line whose key ID is no longer in GCM mode at re-encryption
11     EVICT_FAIL    dirty metadata line whose eviction failed twice (forces
                     lockdown). EVICT_FAIL names the dirty line, and the
                     ancestor that failed makes no entry of its own.
12     META_WRERR    controller error response on a metadata write-back
=====  ============  ===========================================================

Registers
---------

Offsets are bytes. Reserved bits read 0 and ignore writes. An access to an
unmapped offset completes with PSLVERR. A read of a write-only register
returns 0, and a write to a read-only register is ignored, neither with
PSLVERR. Writes honour PSTRB. While the engine does not run, PREADY stays
low. Once it runs, every access completes in its first access cycle.

==========  ===================  ======  ==========================================================
Offset      Name                 Access  Fields
==========  ===================  ======  ==========================================================
0x000       SME_ID               RO      0x534D4501
0x004       SME_CTRL             RW      bit 0 CFG_LOCK (write 1 sets it, only reset clears it),
                                         bit 1 LOCKDOWN_EN (a write that sets CFG_LOCK still
                                         writes it, later writes do not)
0x008       SME_STATUS           RO      bit 0 RUN, bit 1 REGION_VALID (reads
                                         SME_REGION_CTRL.ENABLE), bit 2 BUILT, bit 3
                                         LOCKDOWN, bit 4 BUILDING
0x010       SME_PROT_BASE_LO     RW      bits 31:30, address bits 31:30
0x014       SME_PROT_BASE_HI     RW      bits 7:0, address bits 39:32
0x018       SME_PROT_SIZE        RW      bits 2:0, region size 1 GiB << value, 0 to 4
0x01C       SME_META_BASE_LO     RW      bits 31:28, address bits 31:28
0x020       SME_META_BASE_HI     RW      bits 7:0, address bits 39:32
0x024       SME_REGION_CTRL      RW      bit 0 ENABLE, bit 1 BUILD (write 1 starts a region build,
                                         reads 0)
0x040       SME_LOG_STATUS       RO      bits 4:0 entries waiting (0 to 16), bits 31:16 entries
                                         lost (saturating)
0x044       SME_LOG_ADDR_LO      RO      head entry's byte address, bits 31:0
0x048       SME_LOG_ADDR_HI      RO      head entry's byte address bits 39:32, in bits 7:0
0x04C       SME_LOG_INFO         RO      bits 3:0 class, bits 14:8 key ID, bit 31 VALID
0x050       SME_LOG_POP          WO      write bit 0 = 1 to drop the head entry
0x060       SME_IRQ_STATUS       RW1C    bit 0 LOG (an entry was added), bit 1 LOG_OVERFLOW
0x064       SME_IRQ_ENABLE       RW      same bits
0x070       SME_STAT_CTRL        WO      write bit 0 = 1 to clear every statistics counter
0x080       SME_STAT_RD_BYPASS   RO      read lines of bypass key IDs
0x084       SME_STAT_WR_BYPASS   RO      write lines of bypass key IDs
0x088       SME_STAT_RD_XTS      RO      read lines of XTS key IDs
0x08C       SME_STAT_WR_XTS      RO      write lines of XTS key IDs
0x090       SME_STAT_RD_GCM      RO      read lines of GCM key IDs
0x094       SME_STAT_WR_GCM      RO      write lines of GCM key IDs
0x098       SME_STAT_META_HIT    RO      metadata lookups that found a verified line
0x09C       SME_STAT_META_MISS   RO      metadata lookups that did not
0x0A0       SME_STAT_WALKS       RO      demand walks started
0x0A4       SME_STAT_EVICTIONS   RO      dirty metadata lines written back
0x0A8       SME_STAT_REKEYS      RO      page re-encryptions finished
0x0AC       SME_STAT_POISON      RO      R beats sent with poison
0x0B0       SME_STAT_SLVERR      RO      R beats and B responses sent with SLVERR
0x0B4       SME_STAT_PF_ISSUED   RO      counter-line prefetches that started a fetch
0x0B8       SME_STAT_PF_DROPPED  RO      prefetches that missed on chip and were dropped for room
0x0BC       SME_STAT_PF_USED     RO      prefetched counter lines met by their first request
0x0C4       SME_STAT_ERR_1       RO      failures of log class 1, and so on up to
...         ...                  RO      ...
0x0F0       SME_STAT_ERR_12      RO      failures of log class 12 (offset 0x0C0 + 4 · class)
==========  ===================  ======  ==========================================================

Region registers (0x010 to 0x024) refuse writes with PSLVERR while CFG_LOCK is
set, whatever PSTRB says, and 0x010 to 0x020 also while ENABLE is 1.
SME_PROT_SIZE stores any value from 0 to 7. A write of ENABLE = 1 is
refused with PSLVERR, and ENABLE stays 0, unless the size value is at most 4,
the protected base is aligned to the region size, the carve-out base is
aligned to a quarter of it, and the carve-out does not overlap the region.

The error log is a 16-entry queue of line-aligned addresses. An entry is in
the queue at most 16 cycles after the response that reports its failure, or
after the DRAM B for a write error, while no other failure waits for the log.
Failures of data lines reach the queue one per clock, and a failed line keeps
its tracker entry (for a posted write, its write slot) until its entry has
been passed on. A failing tree walk likewise holds the requests waiting on
it until its entry has been passed on. A burst of failures can slow the
acceptance of new requests, but every failure ends either in the queue or in
the lost count. Three units
log, each at most one entry per cycle: the slave port, the tracker and the
metadata side (the metadata cache with its walks, and the re-encryption,
which gives way to the walks). Entries of one cycle go into the queue in that
order. An entry that finds the queue full is lost, counted in SME_LOG_STATUS
and flagged by LOG_OVERFLOW, without setting LOG. A pop in the same cycle does
not make room for it. A lost entry still locks integrity mode down if its
class does (see "Errors"), and ``SME_STATUS.LOCKDOWN`` reads 1 from the cycle
after the entry. While the queue is empty
the head registers read 0, and a pop is ignored. ``irq`` is the OR over the
bits of SME_IRQ_STATUS AND SME_IRQ_ENABLE, one cycle later. A new event wins
over a write-1-to-clear of its bit in the same cycle.

Statistics
~~~~~~~~~~

Every statistics counter is 32 bits wide, starts at 0 after reset and wraps
past its largest value.

A line is counted in the read and write counters when it enters the tracker,
under the mode its key ID had when its burst was accepted. Lines of refused
bursts are not counted there, nor are the beats dropped from the first one
that disagrees with WLAST to the end of the burst. A read-modify-write counts once, as a write
line. SME_STAT_META_HIT and SME_STAT_META_MISS count the tracker's counter
requests and MAC slot reads (not MAC slot writes), so their sum equals the
number of those requests, while the split between them depends on timing.
A GCM read line asks for its counter and its MAC slot together. A full-line
GCM write asks for its counter once, and a write whose minor overflows asks
again once its page is re-encrypted. A partial GCM write asks for both in its
read half and for its counter again once that half has passed. For example,
64 full writes to a line at minor 0 add 65 to the sum.
SME_STAT_WALKS and SME_STAT_EVICTIONS also depend on timing and on the
cache's size, and SME_STAT_WALKS includes the walks of prefetches. The three
prefetch counters depend on timing too. A prefetch that finds its line on chip
counts in none of them, and SME_STAT_PF_USED never exceeds SME_STAT_PF_ISSUED.
SME_STAT_REKEYS counts re-encrypted pages (see "Integrity (GCM)").
SME_STAT_POISON and SME_STAT_SLVERR count responses at the slave port, beat
by beat for reads and once per B. A beat with both poison and SLVERR counts in
both. SME_STAT_ERR_n counts every failure of log class n that reaches the log,
including entries lost because the queue was full, so it equals the entries of
class n that were queued plus those lost.

A write of 1 to bit 0 of SME_STAT_CTRL clears every counter, and from then
on the counters count the events that happen after the write's access cycle
A (the cycle in which ``apb_psel``, ``apb_penable`` and ``apb_pready`` are
high). CFG_LOCK does not stop a clear. Most events happen inside the engine,
where the ports do not show their clock. The table therefore gives, for each
counter, when an event is sure to be counted and when it is sure not to be,
from the port handshakes of the line or burst behind it. Between the two,
either can happen. For example, a read line whose AR handshake is in A − 5
and whose R handshake is in A + 80 may or may not be counted.

=================================  ======================================  ======================================
Counters                           Counted when                            Not counted when
=================================  ======================================  ======================================
SME_STAT_RD_BYPASS, _RD_XTS,       the burst's AR handshake is in A − 3    the line's R handshake is in A or
_RD_GCM (per line)                 or later                                earlier
SME_STAT_WR_BYPASS, _WR_XTS,       the line's W handshake is in A − 1 or   the burst's B handshake is in A or
_WR_GCM (per line)                 later                                   earlier
SME_STAT_META_HIT, _META_MISS      the line's AR handshake is in A − 13    the line's R handshake, or its
(per request of a line)            or later, or its W handshake in A − 11  burst's B handshake, is in A or
                                   or later                                earlier
SME_STAT_REKEYS                    the overflowing write's W handshake is  the overflowing write's B handshake
                                   in A or later                           is in A or earlier
SME_STAT_POISON, _SLVERR           the R or B handshake is in A or later   the R or B handshake is in A − 1 or
                                                                           earlier
SME_STAT_ERR_1 to _ERR_12          the controller's R or B handshake that  a slave-port response that reports
                                   reveals the failure (for PROTOCOL, the  the failure, or the DRAM B of a write
                                   first bad W beat) is in A or later      error, is in A − 16 or earlier while
                                                                           no other failure waits for the log.
                                                                           For the entries of a re-encryption,
                                                                           the overflowing write's B is in A or
                                                                           earlier.
SME_STAT_WALKS, _EVICTIONS,        the event comes from a burst whose AR   no bound at the ports
_PF_ISSUED, _PF_DROPPED,           or AW handshake is in A or later
_PF_USED
=================================  ======================================  ======================================

The C header ``include/sme_regs.h`` gives these offsets and fields to
software.

Performance
-----------

Throughput and latency are measured against a controller with 60 to 100
cycles of read latency that moves at most one line per clock, reads and
writes together.

======================================================  ===========================
Figure                                                  Target
======================================================  ===========================
Bypass read or write stream                             one line per clock
XTS, random 2:1 read:write mix                          at least 95 % of bypass
XTS read latency                                        at most 18 cycles over bypass
GCM, sequential 4 KiB streams                           at least 75 % of bypass
GCM read latency, metadata hit                          at most 8 cycles over bypass
======================================================  ===========================

Latency is counted from the AR handshake on the slave port to the R handshake
of the line's beat, with ``s_axi_rready`` high, at the same fixed controller
latency.

The GCM stream figures are taken with a controller whose read latency is
fixed at 100 cycles and whose write latency is 2, without reordering. A
stream is one 64-line INCR burst to each of 32 consecutive 4 KiB pages, with
at most 24 bursts issued and not yet completed. Its rate is the number of
beats from the beat at one quarter of the stream to the beat at three
quarters (R beats for reads, W beats for writes, in time order), divided by
the cycles between those two beats. The figure is that rate over the rate of
the same stream under a bypass key ID, taken while no key ID is in GCM mode
and no region build or re-encryption runs, so that data reads may use all 96
read slots. A 2:1 mix writes every third page and reads the others. A cold read
or mix stream runs on pages that a write stream has written once since the
build, and a cold write stream on pages not written since the build. Before
either, 2,048 single-line writes, one to each of 2,048 other pages, push the
stream's metadata out of the cache. Write n of this sweep goes to line n mod
64 of its page, with at most 32 outstanding, and it and burst n of a stream
use AXI ID n mod 16. A warm stream repeats the cold one on the same pages
right after it. The stream and its sweep may lie anywhere in the region, the
mix may write any of the three thirds, and the traffic before the sweep is
free, so a target holds only if it holds for all of them.
