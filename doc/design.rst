Sangamon-MEE microarchitecture
==============================

This is the design as built, written for someone about to work on it. The
ports, registers and rules that a user sees are in the interface
specification. Here we explain how the units get there.

Everything is built around the 64-byte line. The slave port cuts bursts into
lines, the tracker gives every line an entry, and each line makes exactly one
DRAM transfer and at most one pass through the cipher. Every unit on the data
path takes one line per clock, so the engine keeps up with a DDR5-4800 x64
channel at 600 MHz.

Units
-----

.. code-block:: text

        cache (AXI4)                                          controller (AXI4)
            |                                                        ^
            v                                                        |
      +------------+   line requests   +-----------+   DRAM reads  +-------------+
      | sme_axi_in |------------------>|  sme_trk  |-------------->| sme_axi_out |
      |            |<------------------|           |<--------------|             |
      +------------+   R and B         +-----------+   R and B     +-------------+
         |    ^                          |       ^
         |    | modes, hold              | lines | plaintext or ciphertext
         v    |                          v       |
      +------------+  key reads     +-----------+     +-----------+
      |  sme_keys  |--------------->|  sme_aes  |<----|  sme_xts  |
      +------------+                +-----------+     +-----------+
            ^                                             (tweaks, whitening)
            | key port                 +-----------+
                                       |  sme_csr  |<---- APB4, irq
                                       +-----------+

All units meet through SystemVerilog interfaces (``rtl/if``) and share the
package ``sme_pkg``. ``sme_top`` only wires them together and has flat ports.
The GHASH unit (``sme_ghash``) serves four clients: the tracker's read
checks and write tags, the tree walker and the rekey unit (page
re-encryption and the region build).

Slave port (``sme_axi_in``)
---------------------------

An AR or AW is checked for shape, area and lockdown in its handshake cycle,
waits in a two-entry input register, takes its key ID's mode from the key
table's mode flops, and is cut into one line request per clock. The register
takes a burst whenever it has room, so AxREADY depends only on its own state
and on run, never on an input. AxREADY, RREADY and BREADY toward the tracker
are flops, loaded with the room the two-entry register will have in the next
clock, so they open a clock after run rises. A burst taken while its key ID is being
updated is marked and stays at the head without counting towards the drain.
The mark clears in the first clock the update no longer holds that key ID,
and the burst then goes on under the new state. A refused burst still
becomes its full number of lines, marked refused, so the tracker can answer
every beat in the right place of its ID's order without a side path.

W beats are taken only for the write burst at the head of the AW queue, so
every W beat becomes exactly one write line. WREADY is a flop, loaded with
the next state of that condition: a burst will be in the split (it stays, or
the AW register hands over the next one as the last beat goes) and the W
line register will have room. It is therefore high in exactly the clocks in
which a decode of the split and the register would be, and a beat is never
taken ahead of its AW. WLAST is compared with the beat count, and from the
first disagreement on, the lines are marked to be dropped.

A read line is held until every W beat accepted up to its AR cycle has
entered the tracker. Without this gate a read could overtake a write that was
stalled in the write slice, and the ordering rule of the interface would
break. The gate costs nothing while the tracker takes writes.

Line tracker (``sme_trk``)
--------------------------

The tracker is the heart of the engine. Every line takes an entry (128 by
default) that records its line address, key ID, mode and AXI ID at
allocation, and every later step uses those recorded values. One read line and
one write line are allocated per clock.

Ordering uses forward links, so nothing ever searches for who to wake. Two
stages after allocation, the new line is compared against every entry and
every posted write (in flops), and the read ID against every read. The match
that is still the tail of its chain gets a forward link to the new entry. When
an entry finishes, it wakes its successor by index. The same mechanism keeps
per-ID R order, and a separate queue of write bursts collects each burst's
lines and answers its B in order once the last line has left the DRAM write
queue for the master port's queue.

Writes are posted. A write line leaves its entry as soon as its data is
handed to the master port, and the posted-write table keeps its line until
the DRAM B, with its own forward link for the next request to that line. The
DRAM-side index of a read is its entry and that of a write is its
posted-write slot, so responses are routed without a search.

Each posted-write slot also keeps the B queue slot of its burst. An error on
the DRAM B is passed to that slot a clock after the B reaches the tracker, by
an indexed read of the posted-write slot, and makes the burst's B SLVERR if
the B queue has not offered it yet. An error that meets an offered B is only
logged, so the B does not change while it waits for its ready. A posted-write
slot stops pointing at its burst once that B has been sent, because the B
queue slot is then reused.

Four 1R1W line buffers sit behind the RAM wrapper: write data, pads and
tweaks, parked ciphertext and read returns. In XTS mode a read asks for its
tweaks when it is issued, so they are parked long before the data returns. A returning line whose tweaks
are ready goes straight from the DRAM into the cipher, and its plaintext
lands in the read-return buffer. A line that beats its tweaks (possible only
with a very short DRAM latency) parks first and takes a second pass. A write
is picked for the cipher only when the DRAM write queue has a place reserved
for its result, because the cipher never stalls. A partial XTS write reads,
decrypts, merges and re-encrypts inside its entry. The DRAM write queue keeps
each line's entry index in flops beside its RAM. The W valid looks up the
entry's MAC state by that index, and the W ready comes back through
``sme_axi_out``'s grant in the same clock, which leaves no time for the
macro's read delay.

A GCM line asks the metadata cache for its counter in the cycle it may go,
and a read sends its DRAM fetch and its MAC slot request in the same cycle, so
a cold read overlaps both metadata misses with the fetch. The counter response
fixes the IV, and from it we ask for the four pads (E(K, IV || 2) to
E(K, IV || 5)) on the data group and the tag mask E(K, IV || 1) on the mask
lane. Pads are parked in the pad and tweak buffer,
masks and slots in two small RAMs beside it. Tweaks and pads share the
buffer's write port, so the tracker never offers both to the lanes in one
cycle. A line is settled once all of these are back, which normally happens
long before its data.

A returning GCM line whose entry is settled goes straight to the check: the
pads, mask and slot are read in its arrival cycle, and in the next cycle the
ciphertext goes to GHASH while the pad XOR runs beside it. The plaintext waits
in a delay ring as deep as the hash and is written to the read return buffer
together with the tag result, zeroed on a failure, so nothing unchecked ever
sits there. A line that is not settled, or that arrives with a controller
error, parks its ciphertext in the park buffer and takes the check later from
there. We keep parked lines out of the read return buffer because every cold
line parks (see "Cold page budget"), and a parked line in that buffer took each
of its ports twice. A hash result must not meet an XTS decryption at the buffer's write
port, so a hash is not started in the cycle that falls 12 cycles after an XTS
decryption grant. A counter of zero needs no slot and reads as zeros, and a
failed slot answer does not fail it. Its DRAM fetch and slot answer still
complete before the entry can be reused.

A full GCM write takes its minor with an incrementing counter request,
then its pads and mask, and is picked for the XOR only when the DRAM write
queue has a place for it. The ciphertext enters that queue when its hash is
granted, and the tag goes to the MAC slot from the hash result. The queue's
head does not go to DRAM before the cache has taken that MAC write, so a later
request to the line, which waits for the DRAM B, always finds the new tag. A
partial GCM write runs the read check first, merges under its strobes and
then takes its minor as a full write. A write whose minor would pass 63 is held
for re-encryption (see below). A write that cannot take a minor because its
counter line failed fails like a failed read-modify-write read: SLVERR on its B and nothing written. Its
failure reaches the entry through the read return buffer's write event, which
it normally takes in a cycle with no buffer write. A steady stream of landing
lines could keep it out, so after 16 cycles of waiting it stops new cipher and
hash passes and takes the first cycle without a pass result, and the landing
line of that cycle goes to the landing queue. If that queue is full, new DRAM
reads are held as well until the failure is through.

Each kind of metadata answer reaches the tracker on two channels: the bank's
pipeline and the bank's wait lists, which answer waiting requests from a fill's
own copy. Both can carry an answer in one clock, for different entries, and
the tracker takes both without a stall. Each counter channel has its own IV
stage, and the pad and mask queues take two pushes per clock (even and odd
positions sit in two RAM banks of half the depth). The read slots go to two
RAMs, one per channel, and a flag per entry says which of the two holds the
entry's slot. Overflows and dropped writes can also come two at a time.

An answer with again set answers nothing, and the tracker sends the request
again:

- A read's counter request goes again at once, even on a page that is held,
  because its DRAM read is already out and it must finish under the counter
  that its data was written with. The page's drain waits for it, as for any
  read that has started. The read half of a partial write does the same from
  the clock its DRAM read is picked (states ``DRAM``, ``PARK`` and ``DEC``).
- Any other write's counter request goes back through the page hold, because
  it has not taken a counter yet. If its page is queued for re-encryption, the
  write is held, and its retry asks for a counter again. This is the case for
  the writes left on a counter line's wait list behind an overflowing write.
  A partial write whose read half went again is caught once its read has
  passed, so its write half takes its counter after the re-encryption
  (major + 1) and the merged line is written under it.
- A slot read rejoins the slot read queue. It is not sent a second time
  while the first is out, so an entry is never on two wait lists.
- A slot write is sent again with its tag, which the tracker keeps per entry
  until the write is taken.

An entry whose slot write is out stays until the write is taken, and only then
may its DRAM write go and the entry be freed. By default the cache takes a
slot write at its request handshake. A cache that can put a slot write on a
wait list must answer every slot write instead (again clear once it has
merged, again set to hand it back), and is built with ``MAC_WRITE_ACK`` set on
``sme_trk`` and ``sme_rekey``, so that an entry is never reused while a wait
list still holds it.

The AES grants are combinational in ``sme_aes``, on the requests of the same
cycle. The readies that the tracker sees from ``sme_xts`` and ``sme_ghash``
are flops, but they still change in every clock. We never let such a grant
reach a tracker pick or a buffer read address in the cycle it is given,
because the pick alone takes most of the clock. The tracker decides from
flops instead:

- The write side's cipher and hash input queues check their room without this
  cycle's pop. Each has three places, one more than a line per clock needs
  when the pop is counted.
- A bypass line waiting for the DRAM write queue gives way to a hash request
  as soon as it is raised, not when it is granted. The hash grant's age bound
  keeps that wait short.
- On the read side, the cipher and check input registers hold a line only for
  the cycle in which the pad buffer, read return buffer, mask and slot RAMs
  show it. A line that is not granted in that cycle moves into a two-place
  queue behind its register, with everything it read. A new pass starts only
  while that queue has room for the line in the register and the new one, and
  none of these buffers is held for a waiting pass.
- The read side gives the pad buffer's read port to the write side with one
  grant, made from flops. The landing queue's credit and a dropped write's
  16-cycle wait each keep a flag of their own beside their counter for it,
  and the buffer address is selected by this grant, not by the read side's
  pick.

When the lanes grant every cycle, each XTS path still carries one line per
clock and no line waits in a queue, so the read latency is unchanged. The
counter, MAC slot, pad and mask requests of GCM lines have no such path. Their
readies advance a queue or a request register, and the counter pick that one
of them feeds addresses no RAM.

Cipher (``sme_aes``, ``sme_xts``)
---------------------------------

``sme_aes`` has five AES-256 pipelines of 16 stages: the key read, the
initial key addition and 14 rounds. Every stage can encrypt or decrypt, and
the direction travels with the operation. Round keys are never stored: each
operation carries a 256-bit key window and derives the next round key in
step, forward from the cipher key or backward from the decryption start key
(round keys 13 and 14). Lanes 0 to 3 take one line per clock, lane 4 one
block per clock. Two schedulers grant one requester per clock each, in fixed
priority with an age bound (a request that has waited 48 cycles goes first),
and every result returns exactly 16 cycles after its grant. The result's
owner travels beside the lane in a reset pipeline of requester bits, so each
``rsp_valid`` leaves from its own flop (gated with ``rst_n`` for the first
reset cycle).

``sme_xts`` sends the tweak (the line's address) through the mask lane under
the tweak key, and derives T·α, T·α² and T·α³ from the result. Every output
of the unit leaves from a flop. A request from the tracker (tweak, read or
write line) goes into a two-entry slice (``sme_axi_in_skid``) whose ready is
a flop, and the slice's head is offered to the lane. Read and write lines are
whitened on their way into the slice. At the lane grant the tweaks go into a
16-deep delay line, and they meet the lane result 16 cycles later for the
second XOR, whose result is registered. A line with no wait for its grant
therefore takes 18 cycles from the tracker's handshake to its result, two
more than the lane, and a tweak request takes the same.

The wait in the slice varies with the data group's grant, so the tracker can
no longer time a decryption result from its own handshake. ``sme_xts`` sends
it the read line's grant a cycle late (``rd_grant``), and the result follows
exactly 16 cycles after that. The tracker's read side spaces its hash grants
from this signal, so that a hash result never meets a decryption result at
the read return buffer.

GHASH (``sme_ghash``)
---------------------

The GHASH unit hashes one line per clock and has four clients: tracker read
checks, tracker write tags, metadata walks and the rekey unit. Its readies
are flops, so the datapath is offered to one client a cycle ahead, and a
request is taken when its valid meets the offer. The offer stays with the
client that holds it while that client goes on requesting. It also stays for
up to two unused cycles with a client that has shown a request since its
last grant, because the tracker's read side drops its valid in the cycles
in which a hash result would meet a decryption result. Otherwise the offer
moves round robin to the next client with a request, and with no request
anywhere it stays where it is. A request that finds the offer
elsewhere waits at most 13 cycles (three for each client ahead of it, and
one to be seen). For example, with the write side streaming tags and a read
check arriving, the offer moves to the read side after the next write tag,
and back after the read check.

The granted request is registered, and the power read goes to the key table
from that register. The key table registers the powers after its RAM, so
they arrive two cycles after the read, with the request's blocks in the
multiplier input register. The two multiply stages, the sum and the reduce
with mask and compare follow, and the result comes back exactly 6 cycles
after the grant on the client's own port, with the client's ``req_entry``.

Keys (``sme_keys``)
-------------------

The key port stages a data key and a tweak key. A commit or zeroize raises a
hold on its key ID, which the slave port honours for new bursts, and waits
until the slave port and the tracker both report that key ID idle. The slave
port's busy flag is registered and shows its state of the clock before,
which the key table's two settle clocks after raising the hold cover. Then it
writes the key RAMs, computes H on the mask lane and H² to H⁶ with a serial
multiplier (GCM only), updates the mode flops and responds. The decryption
start key is expanded while the drain runs. Each consumer has its own copy of
the key RAMs, written together. After reset every key RAM entry is cleared,
one per clock, before the engine starts to run (128 cycles at 128 key IDs).

For region builds the key table tells the registers whether the internal key
is fresh (committed and expanded since the last build started, with no
COMMIT_INTERNAL executing) and whether any key ID is in GCM mode, counting a
GCM commit from the clock after its acceptance until it responds. It also
pulses when a COMMIT_INTERNAL takes effect, which clears ``BUILT``. These
flags, the key port ready and the hold flags are flops loaded from the next
state of the command, so they keep their timing.

Page re-encryption (``sme_rekey``, ``sme_trk_hold``)
----------------------------------------------------

When a write's increment comes back with overflow, nothing has changed in the
counter line, and bank C pins the line's way so that it stays on chip until the
page is released. The tracker keeps the write's entry and queues it at the
rekey unit. The unit keeps up to four pages in order and re-encrypts one at a
time. A second overflow on a page that is already queued only waits. The
tracker offers each overflowing write from a register, and the unit's ready,
which compares the write's page against its queue, only loads that register
with the next write. The tracker's queue lookup and the unit's page compare
therefore sit in separate clocks. A write whose page shows up in the queue
while it waits in the register is dropped from it and waits for the release
like any other held line.

From the clock a page enters the queue, ``sme_trk_hold`` compares every GCM
entry's page against the queued pages and registers the result. A line of a
queued page that would now take its counter or send its read (a link result or
a wake-up, or a partial write whose read has passed) is caught instead. It
keeps its state (``AR`` for a read or a partial write's read, ``META`` for a
write) and a held flag, so it has neither a counter nor a DRAM access. A held
write does not leave ``META`` before its retry has asked for a new counter,
because its entry still shows the answer to the last request made from it (the
read of a partial write, or the line that used the entry before). Lines
that had already started before the hold took effect go on. Once its page has
left the queue, a held line starts again: reads through the read picker, every
GCM line with a new counter request. For example, take a page whose line 5 is
at minor 7 and line 6 at minor 63. A write to line 5 takes minor 8 and on the
next clock a write to line 6 overflows. The write to line 5 has its counter,
so it goes on to DRAM. A read of line 9 that arrives a few clocks later is
caught and waits for the release.

Note that the hold takes effect two clocks after the page enters the rekey
queue, and the page enters it only after the overflowing write's counter
answer. A write to another line sent right behind the overflowing write
therefore usually takes its counter under the old major and is then
re-encrypted with the page, while a later one is caught and takes minor 1
after the release. The ports cannot tell the two apart, and the testbench
learns which one happened from the line's first DRAM write.

The unit takes the page at the head of its queue and waits four clocks for
the hold to settle. Then it waits for the tracker's quiet signal, which is
high when no unheld entry of the page is between its start and its finish and
no posted write of the page waits for its B. Reads count as finished once
their result is in the line buffer, so per-ID response order never holds up a
re-encryption. A key update that is past its drain holds back the start of a
new page, so that every line is re-encrypted under one state of the keys.

``sme_rekey_page`` then streams the page:

#. It reads the counter line through its own port on the metadata cache (the
   cache returns the whole line with every counter response) and the MAC slot
   of every line but the overflowing one. It fetches every line that has been
   written since the build through the rekey DRAM client, which uses the
   reserved metadata read slots, into a 64-line buffer indexed by line.
#. In line order, once a line's slot and data are there, it sorts the line:
   never written (major 0, minor 0), re-encrypted, or failed (poison or error
   on the fetch, lost MAC slot, reserved bit, key ID not in GCM mode). It then
   asks the AES data group for three grants under the line's key ID: the old
   and new tag masks, the old pads and the new pads. A never-written or failed
   line uses the overflowing write's key ID for these grants. Results carry
   the line's ring slot in their tag. There are eight ring slots, and a line
   takes one at its first grant, so the lanes never stall.
#. As the new pads arrive, the old ciphertext is read from the buffer. The two
   pad sets are folded into one, so the new ciphertext is the old ciphertext
   XOR both pads (for a never-written line the old pads are dropped, which
   encrypts zeros). GHASH takes two passes per line: a check of the old
   ciphertext against its slot, and the tag of the new one.
#. The head line is written to DRAM, its MAC slot is written through bank M,
   and a failed line is logged under the key ID of its slot. A failed line is
   written as 64 zero bytes with a zero tag, and its slot keeps its key ID. A
   line whose slot was lost to a failed MAC fill gets key ID 0 and no entry,
   because the fill's own entry (META_POISON or DRAM_RDERR) already stands
   for it.
#. After the last line, the counter line rolls to major + 1 with every minor 0
   in one bank C pass. Once every line write has its B, any write error is
   logged with the key ID that the line's rewrite recorded, the page leaves
   the queue, its counter line is unpinned and ``page_done`` pulses for one
   clock.

The new major (major + 1) is formed once per page, over the two clocks after
the counter answer. The carry out of the low 29 bits is registered with the
answer, and both halves are added in the next clock. We split it because the
58-bit increment in one clock, in front of the line info register, missed the
clock by 13.0 ps (``make synth_unit UNIT=sme_rekey``). A line takes its first
grant one clock after it is sorted, so even the earliest grant, two clocks
after the answer, sees the new major. The split adder is its own module
(``sme_inc_split``), and ``make formal`` proves it equal to a plain 58-bit
increment for every value, so the carry into the high half is covered
although no test rolls a page whose low 29 major bits are all ones. The
assertion ``a_page_iv_mask`` in
``sme_rekey_chk`` compares the new mask's IV of every mask grant with the old
one. The earliest grant does occur, because in a copy with the new major one
clock later ``d_gcm_hammer`` and ``f_rekey_ctr_miss`` fail that assertion on
seed 1 (``dv/tb/run_tests.sh``), while ``f_rekey_double`` passes.

The unit takes both answer channels of its metadata port. A counter read or
a roll that is handed back is sent again, a slot read that is handed back is
read again before the remaining slots, and a slot write that is handed back is
sent again before the head line is done.

The overflowing line is neither read nor written by the unit. Its write is
released with a keep flag, asks for its counter without an increment, gets
minor 0 under the new major and runs as an ordinary full write (a partial
write merges again from the read result it kept). So the write's own data
becomes the line's minor-0 content under its own key ID, and hammering one
line re-encrypts its page once every 64 writes.

Each line needs three data group grants and two GHASH passes, so a page needs
at least 189 grants once its fetches are back. The rekey requester has
priority over write pads on the data group, and GHASH serves the rekey client
last, with its age bound. We have no figure for the length of a re-encryption
itself. ``f_rekey_perf`` measures what a hammer stream sees of it, the B gap
at each overflow, and the README gives the result.

Log entries of the unit share the metadata source of the registers. The walks'
entries pass straight through, and the unit's entries wait for a cycle without
one.

The unit testbench of ``sme_rekey`` runs builds only, so re-encryption is
tested at the top level. ``d_gcm_hammer`` overflows one page twice with lines
of two key IDs, and ``r_reenc_owners`` overflows a page that holds three key
IDs, a tampered line and a zeroized owner. The ``f_rekey_*`` tests add the
cases around an overflow: counter misses, same-ID bursts, key updates, poison
and error responses on the fetches, write errors, lost MAC slots and reset.
The test plan describes each of them under "Re-encryption tests", and the
README gives the seeds that pass.

Region build (``sme_rekey``)
----------------------------

A build waits until no page is queued or under way. It runs in four steps:

#. It holds the invalidation request to the metadata cache until the cache has
   drained its eviction walks and sent write-backs and dropped everything.
#. Every counter line and node of a fresh tree is zero with version 0, so the
   AAD of every line is the same 64 zero bytes. We hash it once per build on
   the GHASH unit (rekey client) and keep the 56-bit result.
#. The tree is one contiguous range after the MAC lines, with the size of each
   level a shift of the size field. The front end walks it four lines at a
   time and asks the AES data group (rekey requester, internal key) for the
   four tag masks E(K, J0). It asks only when the writer has a free slot for
   the results, because the lanes never stall. Eight slots cover the 16-cycle
   latency at one grant every four clocks.
#. The writer XORs each mask with the hash, writes the lines to DRAM one per
   clock through its own master-port client and counts the B responses. Once
   the last line has its B, the front end pulses done to the registers, with
   a failed flag if any B was an error.

Reset drops the build or a page at any point. The queue, the hold flags and
the pins are all cleared, and the registers come out of reset with the region
not built.

Metadata cache and walker (``sme_mcache``, ``sme_walk``)
---------------------------------------------------------

The cache has two banks, C for counter lines and tree nodes and M for MAC
lines, each 8-way with half of the capacity and its data in eight 64-bit
column RAMs. Both banks share a file of 32 MSHRs, an 8-entry write-back
buffer (four entries per bank) and one master-port client. Requests that must
wait sit in each bank's wait lists. Every part is its own
module under ``rtl/mcache``, and ``sme_mcache`` only holds the geometry, the
invalidation of a region build and the wiring.

The tracker and the rekey unit reach the cache through ``sme_mcache_port``.
Each of its two clients has a one-entry skid buffer per request kind whose
ready is a flop. The rekey unit goes first, and the winner is loaded into a
request register that drives the cache, with the client in the top bit of the
entry. The cache's responses and answers are registered once and routed back
by that bit. A metadata request thus spends one clock in the port on its way
in and its answer one clock on its way out.

The set of a metadata line is the low bits of its line number, with one set
per KiB of cache in each bank (64 sets at 64 KiB). A page has eight
consecutive MAC lines, so writes that each touch the same line offset of a
different page reach only one set in eight of bank M, and the other MAC lines
stay where they are. For example, a stream that writes line 0 of 1024 fresh
pages pushes older counter lines out of bank C but leaves the MAC line of
lines 8 to 15 of an older page dirty in its way. A test that wants a page's
MAC lines back in DRAM has to spread its writes over the line offsets as well.

A bank C pass looks up exactly one line. It is a tracker request (its counter
line), one level of an ancestor search, an install from
the walker, one level of an eviction walk's parent bump, or the clearing of a
pin. Every pass goes through seven stages:

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Stage
     - Work
   * - P
     - Pick one pass and compute its line (the counter line of a request, the
       chain line at the search or bump level, or the line of the MSHR to
       install). The set's tag row is read from its RAM.
   * - T
     - Take the row (tags and levels of eight ways) and the set's valid,
       dirty and pin bits and round-robin pointer from flops into registers.
   * - C
     - Compare the tag against the eight ways and register the hit. The line
       also goes to the MSHR file and the write-back buffer, which compare it
       in flops and answer at D.
   * - D
     - Decide: respond, append to a wait list, hand back, fail, take the
       first MSHR of a miss, take the next level of a search, start a walk,
       install, bump or claim an eviction buffer. The dirty bit is set here
       and the column read is issued.
   * - R
     - RAM read. A bump in an MSHR or write-back copy lands here. The entry
       registers the old version at D and writes the increment in R, which
       also gives it to M.
   * - M
     - Forward the youngest of the last three writes, then increment, bump or
       assemble an install. Walk starts leave here, and the counter response
       is registered for the next clock.
   * - W
     - Write the column (or the whole line of an install).

Each group of stages is a module of its own. ``sme_mcache_bankc_lookup``
holds P, T and C with the tag arrays (``sme_mcache_bankc_tags``),
``sme_mcache_bankc_decide`` holds the decision of D, and
``sme_mcache_bankc_data`` holds R, M and W. ``sme_mcache_bankc`` connects
them to the search table (``sme_mcache_bankc_search``) and the wait lists
(``sme_mcache_bankc_ans``).

The tags and levels of a set sit in one row of a ``sme_ram_1r1w`` (a 64x248
array at 64 KiB, which the wrapper maps to register file macros), and the
bits that need a reset stay in flops. There is one set read per clock, and no
array leaves the bank. The RAM wrapper has no write mask, so an install writes the
whole row from the set that D holds. The row of a pass misses an install made
in the clock of its read, and T patches that one in. The set read in T takes every tag write made while the pass travels to
D (installs and dirty bits at D, clean-again overflows and pins at M, unpins),
so D chooses an install's victim from current state. The hits, on the other
hand, are one clock old at D. D therefore keeps the lines whose place its own
previous decision changed (the MSHR it allocated, a line it installed and that
install's victim, the eviction buffer it claimed). A search or bump pass that
meets one of them, or an MSHR hit that has been freed since, looks up again at
once. A tracker request in that case is handed back with ``ctr_rsp_again``
and the tracker sends it again. We chose that over a re-lookup because a
re-lookup needs a place to hold the request inside the bank. The same
happens to a miss whose MSHR picks are a clock older than an allocation. For
example, two cold pages under one node whose searches reach the node on
consecutive clocks would otherwise both allocate it. The second one sees the
first's allocation at D and goes round again, and then anchors its walk on the
first one's node MSHR.

Bank C's free MSHRs (the lowest seven) are picked one clock ahead from the
registered free vector, and D takes them only if they are all still free. Bank
M picks the highest free MSHR outside that set, so the two banks never take
the same one. Each entry's rank among the free ones comes from a prefix count
over the 32 entries that saturates at 8, five adder levels deep, and pick j is
the free entry of rank j + 1. A loop that counted through the entries in
series made this pick the slowest path of the cache.

The line data of the MSHRs and of the write-back buffer stays in flops. The
walker reads two MSHR lines and one write-back line in the clock it presents
their index, and a RAM would answer a clock later. Every data bit is one
AND-OR of its writers and its own value, from one-hot selects per entry and
MAC slot (a DRAM fill, a moved line, a MAC slot write) or per version field (a
bump). A slot write wins over a fill or a move of its own entry. A bump only
reaches a verified node line, or a write-back entry that waits for its walk,
so it never meets another write. The bump reads only the eight version fields
of its entry and registers the new version, which bank C takes at R. It reads
them with the registered lookup index, because bank C only bumps the entry its
lookup hit and the bump index itself is decided late in D. Each carry of the
56-bit increment is written as an AND of the bits below it, since a ripple
carry of that length does not fit the clock. ABC still maps the carries to
one chain, so the bump misses the clock (see Timing in the README). Every
read of a line is an AND-OR of one-hot selects as well, because ABC maps it
to about half the cells of a mux tree on the index. Bank M serves the install of D and the MAC slot of a request that
hits an MSHR from one read, since a pass is only ever one of the two. That
leaves four 512-bit MSHR reads (two for the walker, bank C's install and bank
M) and three on the write-back buffer (the walker, the DRAM write and the
bump).

Misses and ancestor searches
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A request whose counter line is in no way, MSHR or write-back entry misses. At
that first miss D takes an MSHR for the counter line, so its DRAM fetch starts
at once, takes a walk slot, and appends the request to that MSHR's wait list. It
also reserves MSHRs for every node level up to the top (6 more at 16 GiB),
because nobody knows yet how many levels are missing. The walk slot's entry in
the search table then holds the page, the next level and the counter line's
MSHR.

A search pass looks up the chain line at its level. If the line is in a way or
in an MSHR, that is the walk's anchor, and D grants the walk: it takes MSHRs
for all the levels between the counter line and the anchor in that clock,
starts the walk and gives back the whole reservation. If the line is off chip,
the next pass looks one level higher. At the highest node level a miss anchors
on the on-chip top. A line held by the write-back buffer or an eviction walk,
and an anchor whose walk count is full, make the search wait for progress,
after which it looks at the same level again. The walker is unchanged. It gets
a walk start with all its MSHRs and the anchor, as it always did.

For example, a cold read at 16 GiB whose page has its level-2 node in a way
takes the counter line's MSHR at its first miss, passes level 1 (off chip) and
anchors on level 2. The grant takes one more MSHR for level 1 and gives back
all 6 reserved ones. A search pass is picked about every four clocks, so the
node's fetch starts some eight clocks after the counter line's fetch, well
inside the 60 to 100 cycles of DRAM latency.

Counter-line prefetch
~~~~~~~~~~~~~~~~~~~~~

A cold sequential stream otherwise waits for each page's counter line for a
whole fetch and check, so bank C fetches counter lines ahead
(``sme_mcache_bankc_pf``). It keeps the pages of its last four counter lookups.
A lookup that is the first use of its line since the line was fetched (a
demand miss, a first meeting with a prefetching MSHR, or the first hit on a
prefetched way) and whose page P - 1 is in that table marks a stream. We then
offer the counter lines of pages P + 1 and P + 2 (``DEPTH``) to P as prefetch
passes, which carry no tracker entry. A new mark keeps the next page to
fetch if it lies in the new range, so a running stream costs one prefetch
pass per page. The first use is marked by an ``unused`` bit, set in the MSHR
of a prefetch, carried into the way at its install, and cleared by the first
request that meets either.

A prefetch pass has the lowest priority at P, but after 16 passes of other
kinds it goes ahead of everything except an unpin and a climbing bump. In D
it does nothing if its line is anywhere on chip. A miss starts a fetch and
walk exactly like a demand miss, with an empty list, but only while two
demand walk slots are free and, after its chain, the walk reserve and one
more full chain of MSHRs stay free. That room test uses a flag registered
from the previous clock's free count, with two MAC misses of margin, and is
refused in the clock after any bank C allocation. A prefetch that fails it is
dropped, never put on a list.

A prefetch that fails its check with its ``unused`` bit still set, and whose
failing lines no other walk is anchored on, is dropped without a log entry.
The walker looks at the bit a clock after its decision, so a request that
met the MSHR in the clock of the decision is seen. A request that meets such
a failed MSHR is sent again, and after the MSHR has been dropped it fetches
the line itself, so it fails and logs like any demand fetch.

Prefetch is gated by the region being built, some key ID in GCM mode, no
lockdown, no pending build (``inval.req``) and no pending internal-key commit.
The build's drain already waits for every walk slot and MSHR. An
internal-key commit now waits in ``sme_keys`` for ``meta_busy`` to fall after
a settle of six clocks, which covers a prefetch decided just before the
commit became pending.

Wait lists of bank C
~~~~~~~~~~~~~~~~~~~~

A counter request that cannot be answered from a way waits on a list, and the
bank never takes a second pass for it. The lists live in ``sme_mcache_wait``,
a table indexed by the request's entry (the client bit from
``sme_mcache_port`` and seven bits of tracker or rekey entry), so every entry
can wait at once and the request port never closes for lack of room. Each
entry holds its next pointer and its line's slot in the page with the
increment flag. ``sme_mcache_bankc_ans`` owns the table and answers from it.
There are 41 lists, because the table has a list for each of the eight
write-back entries, although bank C only meets its own four (0 to 3):

.. list-table::
   :header-rows: 1
   :widths: 22 40 38

   * - List
     - Who is appended
     - How it is answered
   * - MSHR 0 to 31
     - A request that meets the MSHR in D, and the first miss that takes it
     - From the MSHR's copy once it is verified, or with fail if the fetch
       or its walk failed
   * - Write-back 0 to 7
     - A request that meets a write-back entry
     - With again once the entry is free (its B came back), or with fail if
       its eviction walk failed twice (``SME_WB_STUCK``)
   * - Retry
     - A miss that finds no free walk slot or not enough MSHRs for its chain
     - With again, one request for each released MSHR or walk slot

The engine picks one list that is ready, pops its head in the next clock and
reads the MSHR copy with it, and answers in the clock after that from a
register on the ``ctr_ans_*`` channel, so answers from a list and from the
pipeline can leave in the same clock. A read takes the major and its minor.
A counter write takes minor + 1, which is written back into the copy (the
MSHR becomes dirty and its install dirty). The copy was read before the
previous answer's minor landed, so that one minor is forwarded. Requests that
meet the MSHR meanwhile are appended behind, so one line's requests are
answered in the order they reached D. Every answer carries the whole line as
it was before the request, which the rekey unit reads.

A write whose minor is already 63 is answered with overflow and ends the
list: every request that was behind it on the list gets again, and the
tracker's page hold takes them. Requests appended after the overflow's answer
are answered from the copy as a way would answer them. We tell the two apart
by a generation bit per MSHR list, which every append records and every
overflow from the copy flips, so an entry whose bit differs from its list's
was appended before the overflow. The drain must not last until the list
runs empty, because the tracker sends a handed-back read again at once. A
page's reads that meet the MSHR then circle through the list for good, the
list never empties, the install is never acked and the page never goes quiet.
``sme_mcache_bankc_ans_chk``
asserts that an overflow hands back exactly the requests behind it. If pins are on,
the MSHR remembers the overflow and its install pins the new way, exactly as a
way hit pins its way at M. An unpin that finds the line still in its MSHR
clears that flag instead. A roll that meets an MSHR, or misses and starts the
fetch, is handed back with again at once, because the lists answer only reads
and increments. Rolls come from the rekey unit for a pinned line, so they
normally hit.

An install is acked only when its MSHR's list is empty, no answer of that list
is still in flight, and no tracker lookup of the same line sits in T or C.
Otherwise it is nacked and the walker tries again. Those lookups read the tags
before the install and would meet only the MSHR at D. If the MSHR were freed
under them, they would miss and fetch a second copy of a line whose new
minors exist only on chip. Lookups that pick the line in P in the install's
clock or later see the new way through the tag forwarding. A failed counter
line's MSHR is likewise dropped only once its list is empty.

Retry credits count released MSHRs (installs, MAC releases and dropped failed
lines) and finished walks, at most two a clock, and saturate at 7. They are
kept while the retry list is empty, because a release can happen while the
request that waits for it is still between P and D. An unused credit only
hands one later retry back early. A request handed back from the retry list
is marked by its entry, and when it comes back to D and neither starts a walk
nor goes back on the retry list (it meets the MSHR of the page's first miss,
for example), it passes its credit on to the next one. Without that, the lines
of a cold page that all found the walk slots busy would need one release each,
although only the first of them takes a walk, and the rest would wait for
good once the walks ran out.

A search holds no MSHR above the counter line while it waits. This matters
because an eviction walk waits on any parent sitting unverified in an MSHR. If
a search held its level-1 node that way while waiting for a write-back entry
above it, that entry's eviction walk would wait on the search, and nothing
would move again.

Levels that a search passed as off chip can come on chip before its grant,
when another walk is granted them or an eviction walk claims them. D
therefore registers every such event (page and level range). The following
clock marks each search that had already passed a line of that range, and it
makes every search or bump decision of that clock look again. A marked search
starts again at level 1 at its next decision, so the grant never takes
an MSHR for a line that is already on chip. For example, two cold pages under
one off-chip node both pass the node and anchor above it. The first grant
takes the node, the second search is marked and starts again, and then
anchors on the first one's node MSHR.

A failed MSHR at an ancestor level still anchors a search while another walk
or the wait lists hold it. The new walk then fails with it, so the requests
fail as they did before and the bad line is not fetched a second time. Once
neither holds it, the MSHR is freed in that clock, and the search waits.

A request on the retry list carries no line, so the bank cannot tell which of
them wait for a line that has just failed. We therefore hold every failed
MSHR, from the clock it fails, until the retry list has been handed back up to
the tail it had a clock after the failure and every request handed back from
that list has come back to D. Those passes go ahead of the other lists and
take no credits, and credit passes stop until the hold ends. A handed-back
request for the failed line meets the held MSHR in D and fails at once, so one
failed fetch gives one log entry. The hold count is a register of handed-back
requests still on their way back, raised at each hand-back and lowered when
one of them reaches D. Bank M holds a poisoned MAC fill the same way. Its MSHR
goes on merging MAC writes while it is held, answers reads of merged slots,
fails the others and installs the merged slots when the hold ends.

Reservations keep the old grant rule in substance. MAC misses only allocate
while more than 14 MSHRs are free and unreserved, so the 7 kept for walks and
one whole chain of 7 always stay, and a first miss is granted only if enough
unreserved MSHRs are free for its whole chain. A grant therefore always finds
its MSHRs. The counter line takes the first pick, and a grant takes the picks
from the first one up for levels 1 and above. The integrity metadata protocol
explains under "Dirty evictions" why no deadlock follows.

Both tests read a register, because a count over the 32 entries does not fit
in front of a decision in one clock. The MSHR file counts the free entries,
takes off bank C's reservations and what the decisions of the same clock
take (a first miss takes its MSHR and reserves its levels, a MAC miss takes
one), and registers the count and bank M's flag. An MSHR freed in a clock
therefore counts one clock later, and the registered count is never more than
the entries that are really free and unreserved.

An eviction walk's parent bump climbs in the same way, one bump at a time
through bank C. Each pass looks up one level above the victim. An on-chip level
that can take the bump ends it. That is a way, a verified MSHR, or a
write-back entry whose own walk has not yet asked for its tag (the entry's
``hashed`` flag, set by the walker). A level in another eviction walk's buffer
ends it with a join answer that names that walk, and the walker decides the
join. A level that is on chip in any other state answers wait, and an off-chip
level is claimed in the bumping walk's eviction buffers and the next level is
looked up. The claim makes the line visible to every other lookup, so no
demand search or other eviction walk can bring it on chip while the bump is
still climbing. A bump that has to wait drops its claims. Above the highest
node level the bump ends at the on-chip top. While one bump climbs, another
walk's bump request waits at P, and the request port stays not ready while it
does. Without that, P could take a tracker request that the port had not been
told it was ready for, and the request would be answered twice.

Bank M runs P, T, L (compare) and D the same way, with one line per pass, its
tags in a RAM row per set (64x224) and its valid masks, dirty bits and pointers
in flops. It touches its data array only in D, so it needs no data forwarding.
The compare in L uses the set as the decision in D of the same clock leaves
it, and D also sees the MSHR and the write-back entry that the decision of the
clock before took, so no decision works from stale hits and no request is
handed back from the pipeline.

MAC requests that cannot be answered in D wait in lists threaded through a
table indexed by their 8-bit entry (``sme_mcache_wait``), with one list per
MSHR, one per bank M write-back entry and one retry list, 37 in all. The
table holds the slot of each waiting read. ``sme_mcache_bankm_ans`` pops one
list per clock and answers from a register on the ``mac_ans`` channel, two
clocks after the pop. A request in D takes one of these outcomes:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Request in D meets
     - Outcome
   * - Way with its slot valid (read)
     - Answered on ``mac_rsp`` from the data array
   * - MSHR with its slot valid (read)
     - Answered on ``mac_rsp`` from the MSHR copy
   * - MSHR without its slot (read)
     - Appended to the MSHR's list, or fails at once if the fill came back poisoned
   * - Way, MSHR or unsent write-back entry (write)
     - The slot merges into that copy and its valid bit is set, answered on ``mac_rsp``
   * - Write-back entry (read), sent write-back entry (write)
     - Appended to the entry's list, answered with again after the entry's B
   * - Nothing (read)
     - New MSHR, appended to its list
   * - Nothing (write)
     - Write-validate into a victim way, answered on ``mac_rsp``
   * - No MSHR for a miss or a move, or no write-back room for a dirty victim
     - Appended to the retry list

Once an MSHR holds its line (the fill merged under the valid mask, or a
poisoned fill), its list is answered in order, one read per clock, from the
MSHR copy without a bank pass. A poisoned fill merges nothing, so reads of the
slots that writes merged get the merged value and the others fail. The MSHR
then installs exactly the valid slots (or is freed if there are none). For
example, a read of slot 0 misses and takes an MSHR, a write of slot 1 merges
into the MSHR copy in the next clock, and a read of slot 2 is appended. If the
fill comes back poisoned, the reads of slots 0 and 2 fail, a later read of
slot 1 gets the written tag, and the way holds slot 1 alone.

A MAC write never waits on an MSHR list. Its client frees its entry once the
write is taken, so a list pointer under that entry could be overwritten by
the next user of the entry. A write is taken when bank M answers it on
``mac_rsp`` after the merge, and one that met a write-back entry already sent
is handed back with again at the B and sent again by its client with its own
fields. ``sme_top`` therefore sets ``MAC_WRITE_ACK`` on ``sme_trk`` and
``sme_rekey``, so both count a MAC write as taken at its answer, not at the
request handshake, and keep same-line order until then.

An install is picked at P only when its MSHR's list is empty, goes through T,
L and D like any pass, and writes the way and frees the MSHR in D only if the
list is still empty and no lookup of the same line is in T or L. Otherwise it
is dropped and picked again. Without the check, a lookup that found the MSHR
in L would reach D after the MSHR was freed. A write-back entry of bank M is
given out again only once its list has drained.

Requests on a write-back entry's list are handed back with again, one per
clock, after the entry's B. The retry list pops one request with again per
release of any MSHR, walk slot or write-back entry, and also when room for a
miss comes back without a release (a walk search that gives back its
reserved MSHRs). Each pop is one credit of a two-bit counter, and the credits
are dropped while the list is empty. MAC lines have no eviction walk, so a
bank M write-back entry can never be stuck, and a request on its list always
gets its B.

A re-encryption asks for the MAC slot of every line of its page, and a
poisoned MAC fill fails the reads on its list. The later reads of the same MAC
line may reach D only after its MSHR has been released, and a second fetch
would come back clean.
Bank M therefore keeps a record of the slots that such fills lost, fails
re-encryption reads of those slots in D, and clears a slot when a write reaches
it. Other reads are not affected. The record covers the whole page under
re-encryption, with a row of eight slot bits for each of its eight MAC lines
(64 flops and the page address), because more than one MAC line of a page can
come back poisoned before the first one's slots have all been read. For
example, if MAC lines 2 and 5 of the page both fail, rows 2 and 5 are both
kept, and a late read of line 2's slot 4 still fails. The row is indexed by
the low three bits of the MAC line address, which works because the MAC lines
of a page are eight consecutive lines in the aligned carve-out. The first
failure of a MAC line marks its other seven slots, and each later failure or
landed write clears its own slot. Failures come from D and from the list
answers, and both can update the record in one clock. A failure on another
page replaces the
record, which is safe because ``sme_rekey`` works on one page at a time and
answers every slot read of a page before it starts the next.

The record is checked before a partly valid way is moved out for a fetch. A
poisoned fill installs the line's valid slots, so the way can hold the line
without the slot that a late read asks for, and moving it out would fetch the
line a second time. A slot that is still valid in the way or in an MSHR is
answered from there as usual.

An increment that overflows changes nothing, so M clears the dirty bit that D
set for it, unless the line was dirty before or a younger write or install
of the same way is in R.

``sme_walk`` runs up to four demand walks and four eviction walks, one for
each bank C write-back entry. Bank C hands out only the demand slots (0 to 3),
so a victim never waits for a walk. A demand
walk waits for every fetch of its chain, checks the levels top down on the
mask lane and GHASH (metadata client) against the versions in their fresh
parents, and installs the chain top down once every level has passed. When a
level fails its check or comes back poisoned, that level and every level
below it fail, and the requests waiting on them fail too. The levels above
it passed against a trusted parent, so they are verified and installed as
usual. Another walk may be anchored on one of them, and a
replayed counter line must not fail its sibling page, whose chain is
intact. The failing line is logged by the walk that fetched it, never by a
walk that anchored on its MSHR.

A fill that comes back with controller poison or an error response sets its
MSHR's poison flag, which fails the line. An error response without poison
also sets the MSHR's read-error flag, and the walk then logs the line as
DRAM_RDERR instead of META_POISON. A fill with both is one META_POISON entry.

The walker is split the same way. ``sme_walk_demand`` holds the demand
walks, each ``sme_walk_evict`` one eviction walk, ``sme_walk_top`` the on-chip
top and ``sme_walk_log`` the log queues. ``sme_walk`` drives every output of
the walk interface itself, and the walkers have flat ports. It shares the
mask lane between the eviction walks and the demand check stage, and the DRAM
read and write channels between the eviction walks, each through an
age-bounded grant (``sme_grant``). A DRAM request that has not been taken
keeps its grant, so the port sees it stable. The DRAM index carries the walk
and the level. The walker keeps the queue of lane results and a registered
stage in front of GHASH. The parent version of a demand check is registered
too, so no MSHR read reaches the lane or GHASH request in the same clock.

An eviction walk whose bump meets another walk's buffer asks that walk in the
clock of the answer. The holder accepts from its own bump answer, through the
fetch and the check, until the tag request of that level is offered to the
mask lane. A join is recorded as a bit of the holder's join mask (eight slots
per level) and the joiner waits. Once the holder's checks pass, it applies its
mask one slot per clock. It reads the slot's version from the checked copy,
registers it, writes the version plus one back a clock later and hands the old
version to the joiner, which takes it as its anchor version and goes on to its
own fetches and tags. A level's tag request is held while that level still has
a bit in the mask or a bump on its way into the copy, so the tag always covers
every joined bump. For example, C0 and C1 share the off-chip node N1. C1's
walk claims N1 and fetches it. C0's bump meets N1 in C1's buffer while the
fetch is out, and C0's slot goes into C1's mask. When N1 passes, C1 bumps C0's
slot, C0 is tagged under its new version, and C1's walk writes N1 with both
bumps.

If the holder's check fails, or the holder was itself a joiner whose holder
failed, it drops its mask and every joiner in it has failed once. A joiner on
its first failure drops its claims and bumps again, and on its second it logs
its victim and stays in the write-back buffer, like a walk whose own check
failed twice.

A refused joiner drops its claims and keeps the holder's index, the level and
the holder's generation, which counts the victims that walk has taken. It bumps
again in the first clock in which the holder has a new generation, or no longer
blocks the level. A holder blocks a level while its own bump is in bank C, and
from its tag request of that level until its last B. Both are registered
state, so a refusal that arrives after the B sees the condition true at once.
A refused joiner never takes a wake. Other waiting eviction walks bump again
on a wake from the cache (a B, a freed MSHR or a victim reaching its entry), a
passed check or released buffer of another eviction walk, or a verified MSHR.
A wake that arrives while their bump is in bank C sends it straight back.

``sme_walk_log`` hands one entry per clock to the metadata source of the
registers and drops none, so the register queue's lost count is the only
place where a walker failure can go missing. A failed MAC fill reaches it
from flops in the cache a clock after its DRAM response, with its class
picked the same way as a walk's, and cannot wait, so its queue is served first.
It takes at most one entry per clock and is emptied every clock, so it never
holds more than one. Eviction failures come next and demand walk failures
after them, and both wait for room. A demand decision is held while the walk
queue is full, and passing chains wait as well, which keeps the queue's ready
out of the chain check path. An eviction walk that failed twice stays in its
check state until its entry is taken, and the lowest such walk goes first. ``sme_walk_chk`` asserts that no entry
is ever pushed into a full queue.

The eviction walk registers the old and the new version of every level of its
chain before it asks the lane for checks and tags, because each of them comes
out of a 56-bit increment or decrement, and a 56-bit carry does not fit one
clock behind a select. Each buffered line's own bump is added in two halves
over two clocks after the line arrives, and the write data and the tags read
it from there. A top or join answer is stored as the version before the bump,
and the anchor's new version is added up in halves over the next two clocks.
A bank C answer gives the new version, and the decrement that gives the
anchor's old version is split the same way. The anchor version is set at
least two clocks before the first tag or check. The on-chip top writes an
eviction bump one clock after the answer and hands the pending version to any
read of that entry in between. The chain lines of the victim's page are
registered per level when the walk starts, so no line sum reaches the DRAM,
lane or GHASH requests. A failing demand
walk hands its log entry to ``sme_walk_log`` one clock after its decision,
and the chain line of the failing level is added up from registered values in
that clock.

A write-back that comes back with an error response is logged by
``sme_walk_log`` as META_WRERR at its line, after the other queues. The
write-back entry keeps its line and is not handed out again until its log
entry is taken, so a burst of failed write-backs can wait there for as long
as the log is busy and none of them is lost before it reaches the log queue.

The unit testbench (``dv/unit/meta``) runs both units with the real
``sme_ghash``, whose other three clients are kept busy in spells, against
OpenSSL tags and a model of the counters and MAC slots. It injects tampered,
poisoned and replayed lines and SLVERR responses, and checks every response,
every metadata write (a new version and the modelled contents) and that each
faulty line is logged exactly once with its class. A burst case runs six rounds of seven failing walks and 24
poisoned MAC fills. DRAM holds the reads of a round and then returns the
counter lines, and from a lag later the MAC lines one per clock, so that the
MAC fills arrive while the walks decide. It requires one log entry per
failure (186 in all). Before the walks waited for room in the log, it lost
3 to 7 entries on each of seeds 1 to 3 at 1 GiB and 16 GiB with a 64 KiB
cache. A watchdog fails the run when no response arrives for 20,000 cycles.

Two directed cases follow the failed-fetch and prefetch fixes. In the retry
case eight cold walks, whose fills DRAM holds back, take the four demand walk
slots and the head of the retry list, and thirty reads of page X wait behind
them. X's counter line is tampered (or poisoned, in every other round), so
X's own walk fails once the slots free up. In each of four rounds the line
must be fetched once and logged once, and every read of X must fail. The
case does not show that some of the reads are still on the retry list when
the line fails, because mutant row 48 (the flush ended at its first pop)
passes it. In the stream case twelve streams of six cold pages are stopped 0 to 15 clocks after
the last page's request, by the invalidation of a new build or by an
internal-key commit, while the prefetches ahead may still wait for their
pass. No prefetch may start while either is pending (``a_pf_no_build``), and
the cache must go idle for the commit. Over the whole run at most four
counter-line fetches may be out on the MSHR port, one per demand walk slot,
and the run must reach four.
The default run, which ``make test`` uses, takes three 16 GiB seeds with a
16 KiB cache and one 1 GiB seed with a 64 KiB cache. ``run.sh --stress``
runs twice as many requests on six 16 GiB seeds and the 1 GiB seed for use
outside CI. The test plan gives the default run's figures and the state of
the stress run.

Cold page budget
~~~~~~~~~~~~~~~~

A cold read line costs far more time in its tracker entry than a warm one,
because the first line of a page starts the counter line's fetch and its walk,
and every other line of the page waits on that MSHR's list. We follow line j
of a cold page whose lines are allocated from clock a on. The predicted
figures below assume one allocation per clock and no queueing. The measured
ones are averages from a trace of every tracker entry's state, counter and
slot flags and both ports' handshakes, taken over a cold read stream of the
``d_gcm_perf`` pattern (32 pages of 4 KiB under 16 IDs, metadata swept out
first, 100 cycles of DRAM latency, seed 1, default build). The trace was taken
on design ``5062f3a``, before counter-line prefetch was added, so every page
in it waits for a whole counter fetch and check, and no make target
reproduces it.

.. list-table::
   :header-rows: 1
   :widths: 60 20 20

   * - Stage of a cold read line
     - Predicted (clocks)
     - Measured (clocks)
   * - Accepted to counter request picked
     - 3
     - 9.7
   * - Picked for DRAM to AR handshake
     - 2
     - 2.2
   * - First line of the page to the counter line's AR (bank C P to D,
       MSHR, AR queue)
     - 10
     - 16.6
   * - Counter line fetch, AR to R
     - 100
     - 102.0
   * - Walk verification, counter line R to the list's first answer (mask
       lane 16, GHASH 4, install pass)
     - 30
     - 36.1 (median 33)
   * - Answers from the list (median)
     - 64 in 63 clocks
     - 64 in 63 clocks
   * - Slot request to slot answer (MAC line fetch, list)
     - 100 to 110
     - 114.6
   * - Counter answer to pads and tag mask
     - 19
     - 19.0
   * - Data fetch, AR to R
     - 100
     - 103.2
   * - Data R to parking
     - 1
     - 4.0
   * - Parked to second pass
     - 1
     - 54.2
   * - GHASH and tag check
     - 6
     - 6.0
   * - Checked to R beat (in-order return)
     - 1
     - 24.8
   * - Whole entry, allocation to free
     - about 170
     - 203.9

The counter of line j is known at about a + 11 + 100 + 32 + j, and its pads
19 clocks later, while its data lands at about a + j + 108. A cold line
therefore always arrives before its entry is settled, and it parks, whatever
the sizes of the cache. In the trace 2,045 of the 2,048 lines parked. A parked
line kept in the 1R1W read return buffer would use each of its ports twice
(the ciphertext written on landing and read for the check, the plaintext
written by the check and read for the R beat), which caps a cold read stream
at 0.5 lines per clock. With the park buffer each buffer sees one write and
one read per parked line, and the time an entry spends parked is its wait for
the counter.

A cold page of the read stream costs the following passes and DRAM transfers.
The measured figures are from ``dv/tb/run_tests.sh d_gcm_perf:1`` (default
build).

.. list-table::
   :header-rows: 1
   :widths: 60 20 20

   * - Per page of 64 lines
     - Predicted
     - Measured
   * - Bank C passes (lookups, installs, bumps, searches, prefetches)
     - 66
     - 80.0 (65.8, 9.6, 1.3, 1.3, 1.9)
   * - Bank M passes
     - 72
     - 73.3
   * - DRAM reads (data, MAC, counter, node)
     - 64, 8, 1, under 1
     - 64, 8, 1.03, 0.31
   * - DRAM writes (MAC, counter write-backs)
     - 0
     - 8, 1.34

The write-backs belong to the test, not to the stream. Before the cold phase
the test writes one line in each of 2,048 other pages to push the stream's
metadata out, and that leaves every set of both banks full of dirty lines
(partly valid MAC lines with one slot, and counter lines). Each of the
stream's eight MAC installs per page evicts one of them, and so do most of
its 1.3 bank C installs. In the trace above every one of the 256 MAC lines
written back belongs to the swept pages, and none to the pages read.

Each resource caps the stream at its capacity over its use per line:

.. list-table::
   :header-rows: 1
   :widths: 60 20 20

   * - Resource (read stream)
     - Use per line
     - Cap (lines per clock)
   * - Read return buffer and park buffer, each port
     - 1
     - 1.0
   * - DRAM channel, one transfer per clock
     - 82.7 / 64
     - 0.77
   * - Tracker, 128 entries (see below)
     - about 170 clocks
     - 0.79
   * - Read slots, 88 for data (8 of the 96 are kept for metadata while a key
       ID is in GCM mode) over 103 clocks
     - 1
     - 0.85
   * - Bank C
     - 80.0 / 64
     - 0.80
   * - Bank M
     - 73.3 / 64
     - 0.87

The tracker's cap depends on the rate r itself. The list answers line j at a
fixed offset from the page's first line, while line j is allocated j / r
clocks after that first line, so an entry lives about 170 + j - j / r clocks
and on average 170 + 31.5 (1 - 1 / r). With 128 entries, r = 128 / L gives
r = 0.79 for reads. A posted write keeps its entry for 2 clocks of pick and
21 of hash, MAC write and DRAM queue after its pads (both measured in a trace
of the cold write stream), so L is about 185 and r = 0.74.

With these caps a cold read stream could reach 0.77 lines per clock, set by
the DRAM channel, and a cold write stream 0.74, set by the tracker.
``dv/tb/run_tests.sh d_gcm_perf:1`` measures 0.659 lines per clock for cold
reads, 0.749 for cold writes and 0.626 for the cold 2:1 mix. "Limits of the
cold streams" below gives them against their bypass baseline, together with
the warm streams.

Cold reads fall short of the caps because an entry lives 202 clocks, not 170,
and 121 of them are the wait for the counter (same command). About two pages
in three get no counter prefetch and wait for a whole fetch and check, for the
reasons given in "Limits of the cold streams". The counter requests also reach
bank C in the order of the tracker's counter pick, which goes round the entry
indices and not by age, so the list answers a page's lines out of order, and
a line answered early waits for the older lines of its burst.

The ``waiting on order`` count of the performance monitor is this return queue
seen from the AXI side. A 64-line burst must leave in order, so a line that
has been checked waits while older lines of its own burst wait for their
counter answer. It averages 17.0 entries in the cold read phase and 6.3 in the
cold mix (same command). The test's ID pattern adds nothing, because 128
entries hold two bursts and consecutive bursts have different IDs.

Writes do not touch either buffer. A cold write entry lives 175 clocks, 120 of
them waiting for the counter (same command), so cold writes run at about the
tracker's limit, just under the target.

Repeated passes of cold writes
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

A cold write stream makes bank C repeat passes for two reasons, and both come
from the sweep that makes the pages cold. The sweep leaves every set of bank C
full of dirty counter lines, so nearly every install of the stream evicts one,
and the eviction walks of neighbouring victims share a level-1 node. In
``dv/tb/run_tests.sh d_gcm_perf:1`` (default build) the cold write phase makes
0.72 eviction-walk reads per page, and its eviction walks live 161 clocks
against 40 in the cold read phase.

Sibling walks meet at their shared nodes. The first walk of a group claims the
off-chip levels, fetches and checks them, and every sibling's bump then meets
that level in its buffer. If the holder took joins only in the clock or two
between the end of its checks and its tag request, a sibling that bumps again
every few clocks would mostly miss that window, and after the holder lets go
it would fetch and check the same nodes once more. The holder therefore takes
a join from its own bump answer to its tag request, and a refused walk waits
in the walker until the holder lets go (see the eviction walks above). In the
same run the cold writes take 2.1 bump passes per page, with 0.53 joins taken
and 0.13 refused per page.

An install is nacked while its MSHR's wait list is still being answered, while
another walk is anchored on that MSHR, or, if its victim is dirty, while none
of bank C's four write-back entries is free. The demand walk offers it again
eight clocks later, and its walk slot stays busy meanwhile, so the first miss
of the next page can find no free slot and go on the retry list. The cold
writes take 9.6 install passes per page, 8.4 of them nacked, and put 3.3
lookups per page on the retry list for lack of a walk slot. "Limits of the
cold streams" gives what this costs in walk slots.

Limits of the cold streams
^^^^^^^^^^^^^^^^^^^^^^^^^^

``d_gcm_perf`` prints, for every phase, the passes of each bank by kind with
those that did nothing, the write-back entries in use, the lives of eviction
walks and tracker entries, and the prefetch outcomes with the reason of each
drop (the test plan lists the counts). Its percentages are of the bypass
stream of the same kind, taken while no key ID is in GCM mode, so that data
reads may use all 96 read slots. That baseline is 0.949 lines per clock for
reads, 1.000 for writes and 0.968 for the 2:1 mix. While a key ID is in GCM
mode data reads keep 8 of the 96 slots for metadata, and the bypass read
stream runs at 0.859 and the mix at 0.932. Here are the cold phases of
``dv/tb/run_tests.sh d_gcm_perf:1`` on the default build of design
``2a0b1ce``, before the units' outputs were registered. The current design
gives 65.08 %, 69.19 % and 63.28 % of bypass in the three cold phases, and
the README gives what moved them.

.. list-table::
   :header-rows: 1
   :widths: 52 16 16 16

   * - Cold phase, per page unless given
     - Read
     - Write
     - Mix
   * - Percent of bypass (lines per clock)
     - 69.48 (0.659)
     - 74.91 (0.749)
     - 64.71 (0.626)
   * - Bank C passes (of which do nothing)
     - 80.0 (11.6)
     - 82.3 (13.4)
     - 77.8 (9.5)
   * - Installs (nacked)
     - 9.6 (8.2)
     - 9.6 (8.4)
     - 9.7 (8.3)
   * - Tracker lookups (handed back or on the retry list)
     - 65.8 (1.8)
     - 67.5 (3.5)
     - 64.5 (0.5)
   * - Prefetch passes (found on chip or dropped)
     - 1.9 (1.6)
     - 1.9 (1.3)
     - 0.75 (0.66)
   * - Bank M passes (retry list or install not made)
     - 73.3 (1.3)
     - 64.0 (0)
     - 69.7 (0.2)
   * - Prefetches issued, first used
     - 0.34, 0.31
     - 0.63, 0.63
     - 0.09, 0.06
   * - Dropped for no walk slot, for MSHR room
     - 0.91, 0.56
     - 1.19, 0
     - 0.22, 0.09
   * - Bank C write-back entries in use, of 4 (life, clocks)
     - 0.60 (49)
     - 1.98 (172)
     - 0.67 (55)
   * - Eviction walk life (clocks)
     - 40
     - 161
     - 45
   * - Tracker entries in use, of 128
     - 117.6
     - 111.6
     - 114.4
   * - Tracker entry life, of it waiting for the counter (clocks)
     - 202, 121
     - 175, 120
     - 195, 132

No prefetch was dropped for the gate or a stale MSHR pick, and bumps, searches
and unpins did nothing in at most 0.13 passes per page. The warm streams reach
90.52 %, 100 % and 92.81 % of bypass (0.859, 1.000 and 0.898 lines per
clock) on that design, and a read with a metadata hit took 4 cycles more than
in bypass (120 against 116). On the current design the warm streams reach
91.6 %, 100 % and 94.72 %, and a hit takes 6 cycles more (122 against 116),
because the metadata request port registers a request on its way in and the
answer on its way out. In the warm phases a write entry lives 47 clocks and waits 9 for
its counter.

The tracker sets the limit. An entry is held from its allocation to its end,
so the rate is the entries in use over their life, and 111.6 / 174.6 = 0.639
lines per clock is exactly the write phase's 2,048 lines in 3,204 clocks. In
the middle of a stream all 128 entries are taken, so r = 128 / L. The write
target of 0.75 lines per clock needs L of at most 171 clocks, the read target
(0.75 x 0.949 = 0.712) at most 180 and the mix target (0.75 x 0.968 = 0.726)
at most 176. The cold reads spend 121 of their 202 clocks waiting for the
counter, the cold writes 120 of 175 (against 9 when warm) and the mix 132 of
195. Each page whose counter line was not prefetched waits for a whole fetch
and check. That was 66 % of the pages in the read phase (0.34 prefetches
issued per page), 37.5 % in the write phase (0.63) and 91 % in the mix (0.09).

The prefetches are dropped for lack of a demand walk slot. A prefetch must
leave one of the four slots free, so at most two may be busy. A demand miss
holds its slot through the fetch (about 100 clocks), the check (about 36) and
the install, which is nacked while the MSHR's list is answered at one
request a clock and offered again every eight clocks. The 8.4 nacks per page
are those 64 answers, so the slot is held about 100 + 36 + 8.4 x 8 = 203
clocks. A page comes every 64 / 0.749 = 85 clocks, so one demand walk per page
keeps 203 / 85 = 2.4 slots busy, more than the two that a prefetch may find
taken. A prefetched line has an empty list, installs at once and frees its
slot after about 136 clocks (1.6 slots), so the room a stream finds depends on
how many pages it has already missed.

Bank C comes next. At 82.3 passes per page and one page in 85 clocks it takes
a pass in 0.96 of the clocks, and at one pass a clock it carries at most 64 /
82.3 = 0.78 lines per clock. The 8.4 install nacks are most of the 13.4 passes
per page that do nothing. Write-back room is not what holds most of them: in
the read phase, with 0.60 of the four bank C entries in use, the installs are
nacked as often as in the write phase (the monitor does not split the nacks by
cause). The write phase's entries are
busy longer because 0.72 eviction reads per page make its walks fetch nodes
(161 clocks against 40 for reads).

A prefetch that finds no room is dropped rather than held. Holding the
prefetch pass at P until the registered room flag holds, so that it waits in
``sme_mcache_bankc_pf``, nearly removes the drops and shortens the counter
wait, but it lowers the cold read and write figures of ``d_gcm_perf``. While a
demand miss holds its slot through its list, the walk slots stay short
whatever the prefetch room test allows.

The cold figures also depend on where the stream and its sweep lie in the
region and on the traffic that the region saw before the sweep. The read
stream of ``d_gcm_perf`` (from page 1,000, its sweep from page 100,000)
reaches 0.659 lines per clock in ``dv/tb/run_tests.sh d_gcm_perf:1``, and the
same placement after one cold write phase at pages 200,000 and 210,000
reaches 0.5785 (``dv/tb/run_tests.sh d_gcm_perf_placed:1``). We found no
geometric rule that predicts the figure, whether a stream straddling a tree
boundary, a sweep before, after or far from its stream, a stream and sweep in
one level-4 subtree or the set alignment. The metadata fetches per page hardly
change between histories of one placement, so what changes is their timing.

In reads and writes, a page that misses its counter prefetch makes a demand
walk, which holds its walk slot for about 200 clocks (the fetch, the check and
the install nacked while the 64 answers of its list drain). The prefetches of
the next pages are then dropped for lack of a walk slot, so the demand misses
come in runs, and the figure depends on where those runs fall against the
measuring window, the middle half of the beats. The worst read placements put
more lookups on the retry list for lack of a walk slot and wait longer for
the counter (2.0 to 4.9 lookups per page and 128 to 142 clocks in the read rows
1, 4, 5 and 6 of ``d_gcm_perf_placed``, against 1.5 and 121 in
``d_gcm_perf:1``, from ``dv/tb/run_tests.sh d_gcm_perf_placed:<n>
d_gcm_perf:1``). In the mix nearly every page is a demand counter miss
whatever the placement (at most 0.125 prefetches issued per page), so the
counter wait is much the same everywhere (126 to 132 clocks in
``d_gcm_perf:1`` and the mix rows of ``d_gcm_perf_placed``). The worst mixes
lose tracker time to entries that wait for response order instead.

``d_gcm_perf_placed`` runs the lowest placements found, one row of its table
per seed, each after the phases that the row lists in the same region (the
test plan describes it). Rows 1 to 3 are the lowest cold read, write and mix
found. They are the lowest found, not a bound for every placement. The table
gives the measured phases of rows 1 to 3 from
``dv/tb/run_tests.sh d_gcm_perf_placed:1 d_gcm_perf_placed:2
d_gcm_perf_placed:3`` (default build, design ``2a0b1ce``), with the same
kind of stream in ``d_gcm_perf:1`` in parentheses where it has one. On the
current design the three rows give 63.92 %, 72.47 % and 63.63 % of bypass.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Cold phase
     - Read, seed 1
     - Write, seed 2
     - Mix, seed 3
   * - Stream's first page, sweep's first page
     - 1,000, 100,000
     - 28,672, 163,840
     - 79,534, 37,170, writing bursts n mod 3 = 1
   * - Phases before it
     - one write phase
     - one write phase
     - seven mix phases
   * - Bypass baseline, lines per clock
     - 0.949 (0.949)
     - 1.000 (1.000)
     - 0.9725 (0.968)
   * - Lines per clock
     - 0.5785 (0.6594)
     - 0.6755 (0.7491)
     - 0.5657 (0.6263)
   * - Percent of bypass
     - 60.96 (69.48)
     - 67.55 (74.91)
     - 58.18 (64.71)
   * - Tracker entry life, of it waiting for the counter (clocks)
     - 208, 133 (202, 121)
     - 176, 123 (175, 120)
     - 207, 130 (195, 132)
   * - Prefetches issued per page
     - 0.25 (0.34)
     - 0.47 (0.63)
     - 0.13 (0.09)
   * - Lookups on the retry list for no walk slot, per page
     - 4.06 (1.50)
     - 1.50 (3.31)
     - 0 (0)
   * - Entries waiting on response order
     - 17.8 (17.0)
     - 0 (0)
     - 9.6 (6.3)
   * - Warm, percent of bypass
     - 90.52 (90.52)
     - 100 (100)
     - 92.37 (92.81)

Master port (``sme_axi_out``)
-----------------------------

Four clients (the tracker and three metadata classes) share one AR queue and
one AW+W queue. Every access is one beat whose ID carries the class and the
client's index. A read holds one of the 96 read slots from its AR handshake
to its R handshake. The slot free flag is a flop, so ARVALID waits while all
slots are taken and a freed slot is used by the next AR in the clock after
the R. We cannot use it in the R's own clock, because that needs a path from
RVALID to ARVALID, and AXI allows no path from an input to an output. Data
reads are also counted from their grant. While metadata reads can happen
(``meta_reads`` from the registers), at most 88 data reads may be granted and
not yet answered, so metadata always finds 8 slots. Otherwise data may hold
all 96. The AR queue holds two granted reads, which is enough to keep ARVALID
up in every clock of a stream.
Metadata classes go first but data is never starved (it wins after three lost
grants).

Registers (``sme_csr``)
-----------------------

An APB access completes in its first access cycle. Its read data, PSLVERR
and, for a BUILD write, the build start are worked out in the clock before,
from PADDR, PWRITE, PWDATA and PSTRB, which the protocol holds from the setup
cycle on, and from the register state of that clock. They are registered, so
every output of ``sme_csr`` leaves from a flop. A read therefore returns the
state of the setup cycle (of the last waiting access cycle while the engine
does not run yet), and PREADY follows run a clock late. The error log is a
16-entry queue that takes one entry per source per cycle from three sources
(slave port, tracker, metadata, in that order), counts what it loses, and
raises the interrupt. Lockdown watches the three sources ahead of the queue,
so an entry lost to a full log still locks integrity mode down.

An accepted BUILD write pulses the build start in its own access cycle. The
key table sees that pulse in the same clock and refuses a COMMIT_INTERNAL or
a GCM commit that arrives with it. Because a REGION_CTRL write is decided a
clock ahead from the key table's flags, a commit that the key table takes in
that clock is not seen by the decision. The key table closes this window by
checking the region again when the commit leaves its drain (a GCM commit needs
``BUILT`` and no build, a COMMIT_INTERNAL needs no build). That check comes at
least 7 clocks after the commit was taken (the internal settle wait) and 14
for a GCM commit (the key expansion), while the write lands within 3, and a
commit that fails it answers NOT_BUILT or IN_USE and changes nothing.

Statistics events reach the registers as one-clock pulses on ``sme_stat_if``.
The slave port drives the lines it hands to the tracker (not those of refused
bursts), with the mode of their burst, and the R and B handshakes that carry
poison or SLVERR, each from a flop a clock after its handshake. Beats discarded after a WLAST disagreement still enter the
tracker as dropped lines, but they are not counted. The metadata cache
drives its lookup results, the demand walks it grants and the write-back
buffer entries it sends to DRAM. The rekey unit drives the end of each page
re-encryption.
Failures per log class are counted from the three log sources ahead of the
queue, so an entry that finds the queue full still counts.

``sme_csr_stat`` registers a step of 0 to 3 per counter in the clock of the
events and adds it to the 32-bit counter one clock later. An event therefore
shows in its register two clocks after it happens, and neither the event
logic nor the APB read mux sits in series with an adder. A clear zeroes the
counters and the registered steps together, so the events of the clear's own
clock are not counted.

A tracker request counts as a metadata hit when its first lookup answers it
with the line. Bank C answers six clocks after it takes a request and bank M
five, so ``sme_mcache`` delays each request's entry by that much and compares
it with the response of that clock. A request that waits on a list, is handed
back, starts a walk or fails counts as a miss. If the bank pipelines change
length, these two delays must change with them. ``SME_STAT_EVICTIONS`` counts lines of
either bank sent from the write-back buffer to DRAM. Ancestors that an
eviction walk writes straight through are not counted.

Synthesis
---------

``make synth`` builds the design bottom-up, as a block of this size is built
for layout. Every unit of ``sme_top`` is synthesized in its own Yosys run at
full size and mapped to the ASAP7 RVT cells at the slow corner. ``sme_top``
itself is synthesized in one more run with the units as black boxes, so its
netlist holds the real wiring between them. OpenSTA then reads the twelve
unit netlists and the top together and times the whole design in one run.
The unit runs go side by side, one per core and per 4 GB of free memory
(``SYNTH_JOBS`` overrides the count), longest first. A Yosys run that dies on
a signal is started once more, because one such crash (a segmentation fault
in ``sme_trk``'s run) otherwise costs the joined timing of the whole run. The
report names every unit that needed the second run.

Each run elaborates the whole of ``sme_top`` with the slang frontend and then
makes its unit instance the top, so a unit's interfaces come out as flat
ports with the same names in the unit's netlist and in the top's. The slang
frontend derives one module per instance, named after its path. Inside a unit
everything is flattened but the AES round stages, and ABC runs on one module
at a time. Before mapping, the round stages are compared by their RTLIL with
Yosys' numbered names masked, and every copy is pointed at the first stage of
its kind. The even rounds of a lane (2 to 12) differ only in their path
name, so ``sme_aes`` maps 19 stages instead of 28. The comparison is strict
and misses a copy whose numbered objects were created in another order (at
present the mask lane's round 12), which costs run time only. Only the flops are
named after their nets. Names built along whole logic cones reached
thousands of characters and made the ``sme_aes`` netlist 2.3 GB, which the
timing run of the whole design ran out of memory on them.

Under the ``SYNTHESIS`` define (set by the slang frontend) the RAM wrapper
builds every array of more than 4,096 bits from the platform's 1R1W register
file macros, because the flow refuses larger arrays as flops. A macro shape
is picked by depth (``fakeregfile_32x46``, ``64x64`` or ``128x64``) and the
array is built from width slices and, above 128 words, depth banks. The
128-entry line buffers take 8 or 9 macros each, a key RAM 4, the H-power RAM
12, and the 32-deep tracker queues and 16-deep tweak delay lines 12 or 13.
Simulation and ``make elab`` keep the behavioural array unless
``SME_RAM_MACROS`` is defined. The wrapper also
places a buffer (``BUFx4f_ASAP7_75t_R``) on every address and enable pin of
every macro. Yosys hands ABC the logic in front of the macros with the load of
one pin per net, so without these buffers a single small gate drove the read
address of all ten macros behind the tracker's pad buffer port.

The macros do not hold their read data. After a clock without a read their
output is undefined, while the behavioural array keeps ``rd_data`` until the
next read, and several users depend on that: the tracker's line queues keep
their head on the RAM output until it is popped, the read return buffer holds
an R beat while RREADY is low, the write data buffer holds a bypass line that
waits for the DRAM write queue, and the MAC write tag stays on its RAM output
while the request waits. The macro branch therefore registers ``rd_en`` and,
in the clock after a read, copies the macro's data into a hold register.
``rd_data`` is the macro's output in the clock after a read and the hold
register in every other clock, which puts one 2:1 select behind the macro's
218 ps clock-to-output. The hold is in the wrapper, so every array built
from macros reads the same on both branches, whether or not its user relies
on the hold. Both branches return the old contents for a read of
the row being written, as the macro model does.

The testbench builds the macro branch with ``dv/tb/run_tests.sh --config
macro``, which defines ``SME_RAM_MACROS`` and compiles our own models of the
three macros and the buffer cell from ``dv/tb/macros``. They follow the
platform's read behaviour, but Verilator has no X, so after a clock without a
read a model drives its last read data with bit 0 and a moving pattern
flipped. A user that expected the macro itself to hold its data will then see
wrong data in every clock of the hold. In that build the behavioural array is
kept beside the macros, because the metadata cache checker reads the tag rows
from it. Note that the platform's Verilog for the 64x64 and 128x64 macros is
a one-port model whose pins do not match their liberty files, so our models
follow the liberty pins and the 32x46 model.

OpenSTA times the joined netlist at 1667 ps. Both AXI partners, the key port
and the APB host are assumed to launch from and capture into their own
flops, so every port gets 333 ps (a fifth of the cycle) outside the engine.
``rst_n`` is excluded because before placement it is a single unbuffered net
to every flop. Every combinational path from an input to an output port is
listed and fails the run, except the reset gates that hold the output valids
and readies low during reset. Each unit is also timed alone, with every port
launched from and captured by a flop at zero delay. The report
(``build/synth/report.txt``) gives per unit the cells, area, macros, Yosys
time and memory and the worst slack alone and inside ``sme_top``, then the
twenty worst paths of the whole design, the worst paths into each unit from
another unit or a port, and the worst and total negative slack.

A unit netlist can be taken as built from a folder, for example
``make synth SYNTH_PREBUILT=build/synth_unit`` after
``make synth_unit UNIT=sme_mcache``. Every unit run writes the design version
it was made from next to its netlist (``<unit>.version``, the commit with
``+changes`` when ``rtl/`` differs from it), and a prebuilt netlist without
one is refused. The report names each prebuilt unit, its version and whether
its RTL matches the design of the run. ``SYNTH_SKIP`` leaves units out as
black boxes, so that the others can be joined while one is still being
built. Such a run always fails.

``make synth_unit UNIT="sme_trk sme_walk"`` runs only the named units and
times each alone. Its report is ``build/synth_unit/report.txt``.

Outputs not from a flop
~~~~~~~~~~~~~~~~~~~~~~~

Every output of a unit should leave from one of its flops, so that the
joined design meets the clock whenever each unit meets it alone. The timing
run of each unit checks this on its netlist. For every output bit it follows
the worst few timed paths into the port, and the bit counts as driven from a
flop when exactly one flop reaches it through buffers or inverters, or
through a gate whose other input is ``rst_n`` (the reset gates of valids and
readies). A bit reached by an input port, by several flops or through other
logic is listed with its worst slack alone, and so is a tied bit, which no
timed path reaches. A register file macro counts as a flop, because its read
data is launched by the clock.

The report gives each unit's listed ports with their bit count, kind and
slack. A tied port is allowed. Any other listed port fails ``make synth`` and
``make synth_unit``, unless it is named below with the reason that it cannot
take a flop within its latency budget. A unit whose timing run has no
output list, a line of the list that does not parse, or a table row that
does not parse fails the run as well.

An exception is a row of the table below with the unit and the port in
literals, the port as the netlist spells it (``trk.rd_rsp_data`` for the
``rd_rsp_data`` signal of the ``trk`` interface), then the reason and the
port's worst slack. The slacks given here are those of the unit alone
(``make synth_unit UNIT=sme_keys``, ports flop to flop, design ``707cb8e``).

==============  ===================  ==============================================  ==========
Unit            Port                 Reason                                          Slack
==============  ===================  ==============================================  ==========
``sme_keys``    ``keyrd_data.key``   Key of an AES lane, read at the lane's grant    +1258.1 ps
                                     and used by its first round in the next
                                     clock. The key of a request is known only at
                                     its grant, so a flop after the key RAMs adds a
                                     clock to every AES operation. With both
                                     whitening stages registered, the XTS read is
                                     already at its 18 cycles over bypass.
``sme_keys``    ``keyrd_mask.key``   The same for the mask lane (GCM pads and tag    +1258.0 ps
                                     masks, H at a commit).
==============  ===================  ==============================================  ==========

Testbench
---------

The C++ Verilator harness (``dv/tb``) drives the cache side with bursts of
every shape and random back-pressure, plays the security processor on the
key port and the host on APB, and models the controller with 60 to 100 cycles
of latency, one line per clock for reads and writes together, reordering
across IDs, poison and error responses. The reference model (``dv/ref``) was
written from the interface specification alone and predicts every response,
the error log and the DRAM image, using OpenSSL for AES-256-XTS and
AES-256-GCM. The bound checkers in ``rtl/chk`` carry the handshake, FIFO and invariant
assertions of every unit. ``sme_aes`` and ``sme_ghash`` also have unit
testbenches against OpenSSL, ``sme_mcache`` and ``sme_walk`` share the one
described above, and ``sme_rekey`` has one that checks every line of a 1 GiB
build against the reference model.
