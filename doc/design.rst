Sangamon-MEE microarchitecture
==============================

This is the design as built, written for someone about to work on it. The
ports, registers and rules that a user sees are in ``interface.rst``. Here we
explain how the units get there.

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
The GHASH unit (``sme_ghash``) is built and has its own testbench, but it is
not wired into the top level yet, and neither are the metadata cache, the tree
walker and the re-encryption unit.

Slave port (``sme_axi_in``)
---------------------------

An AR or AW is checked for shape, area and lockdown in its handshake cycle,
waits in a two-entry slice, takes its key ID's mode from the key table's mode
flops, and is cut into one line request per clock. A refused burst still
becomes its full number of lines, marked refused, so the tracker can answer
every beat in the right place of its ID's order without a side path.

W beats are taken only for the write burst at the head of the AW queue, so
every W beat becomes exactly one write line. WLAST is compared with the beat
count, and from the first disagreement on, the lines are marked to be dropped.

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
lines and answers its B in order once the last line has been handed to DRAM.

Writes are posted. A write line leaves its entry as soon as its data is
handed to the master port, and the posted-write table keeps its line until
the DRAM B, with its own forward link for the next request to that line. The
DRAM-side index of a read is its entry and that of a write is its
posted-write slot, so responses are routed without a search.

Three 1R1W line buffers sit behind the RAM wrapper: write data, tweaks, and
read returns. In XTS mode a read asks for its tweaks when it is issued, so
they are parked long before the data returns. A returning line whose tweaks
are ready goes straight from the DRAM into the cipher, and its plaintext
lands in the read-return buffer. A line that beats its tweaks (possible only
with a very short DRAM latency) lands first and takes a second pass. A write
is picked for the cipher only when the DRAM write queue has a place reserved
for its result, because the cipher never stalls. A partial XTS write reads,
decrypts, merges and re-encrypts inside its entry.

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
and every result returns exactly 16 cycles after its grant.

``sme_xts`` sends the tweak (the line's address) through the mask lane under
the tweak key, and derives T·α, T·α² and T·α³ from the result. The whitening
XORs on both sides of the data group are combinational, with the output
tweaks carried in a 16-deep delay line, so XTS adds nothing to the lane's 16
cycles.

Keys (``sme_keys``)
-------------------

The key port stages a data key and a tweak key. A commit or zeroize raises a
hold on its key ID, which the slave port honours for new bursts, and waits
until the slave port and the tracker both report that key ID idle. Then it
writes the key RAMs, computes H on the mask lane and H² to H⁶ with a serial
multiplier (GCM only), updates the mode flops and responds. The decryption
start key is expanded while the drain runs. Each consumer has its own copy of
the key RAMs, written together. After reset every key RAM entry is cleared,
one per clock, before the engine starts to run (128 cycles at 128 key IDs).

Master port (``sme_axi_out``)
-----------------------------

Four clients (the tracker and three metadata classes) share one AR queue and
one AW+W queue. Every access is one beat whose ID carries the class and the
client's index. Of the 96 read slots, data may hold 88, so metadata always
finds 8. Metadata classes go first but data is never starved (it wins after
three lost grants).

Registers (``sme_csr``)
-----------------------

An APB access completes in its first access cycle. The error log is a
16-entry queue that takes one entry per source per cycle (the slave port's
first), counts what it loses, and raises the interrupt.

Synthesis
---------

``make synth`` reads ``sme_top`` with Yosys's slang frontend and maps it to
the ASAP7 RVT cells at the slow corner. The eight units and the AES round
stages stay modules and everything below them is flattened into them, so ABC
runs on one module at a time and the whole design fits in about 3.3 GB. The
hierarchy also gives the cells and area of each unit. ``sme_ghash`` is not
instantiated in ``sme_top`` yet, so it is synthesized on its own inside its
unit testbench harness.

Under the ``SYNTHESIS`` define (set by the slang frontend) the RAM wrapper
builds every array of more than 4,096 bits from the platform's 1R1W register
file macros, because the flow refuses larger arrays as flops. A macro shape
is picked by depth (``fakeregfile_32x46``, ``64x64`` or ``128x64``) and the
array is built from width slices and, above 128 words, depth banks. The
128-entry line buffers take 8 or 9 macros each, a key RAM 4, the H-power RAM
12, and the 32-deep tracker queues and 16-deep tweak delay lines 12 or 13.
Simulation and ``make elab`` keep the behavioural array.

OpenSTA times the netlist at 1667 ps. Both AXI partners, the key port and
the APB host are assumed to launch from and capture into their own flops, so
every port gets 333 ps (a fifth of the cycle) outside the engine. ``rst_n`` is
excluded because before placement it is a single unbuffered net to every
flop. Every combinational path from an input to an output port is listed and
fails the run, except the reset gates that hold the output valids and readies
low during reset. The report is ``build/synth/report.txt``.

Testbench
---------

The C++ Verilator harness (``dv/tb``) drives the cache side with bursts of
every shape and random back-pressure, plays the security processor on the
key port and the host on APB, and models the controller with 60 to 100 cycles
of latency, one line per clock for reads and writes together, reordering
across IDs, poison and error responses. The reference model (``dv/ref``) was
written from ``interface.rst`` alone and predicts every response, the error
log and the DRAM image, using OpenSSL for AES-256-XTS and AES-256-GCM. The
bound checkers in ``rtl/chk`` carry the handshake, FIFO and invariant
assertions of every unit. ``sme_aes`` and ``sme_ghash`` also have unit
testbenches against OpenSSL.
