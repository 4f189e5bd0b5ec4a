Integrity metadata protocol
===========================

In integrity mode a data line depends on three kinds of metadata line: its
counter line (one per 4 KiB page), its MAC line (one per 8 data lines) and the
tree nodes above the counter line. These lines move between DRAM, the two banks
of ``sme_mcache`` (bank C for counter lines and nodes, bank M for MAC lines),
the MSHRs, the write-back buffer and the buffers of ``sme_walk``, while
``sme_rekey`` re-encrypts pages and ``sme_keys`` swaps keys under traffic. The
rules below keep that traffic safe. We checked them with Murphi models in
``dv/murphi`` before writing the RTL, and each choice that the models settled is
given with the case that decided it.

The rules serve the three invariants of the engine: a delivered line is
authentic or flagged, no (key, IV) pair is used twice, and every cached
metadata line has a verified ancestor chain.

Ownership and trust
-------------------

1. A metadata line has one on-chip copy at a time. The copy is in a bank way, an
   MSHR, the write-back buffer or an eviction walk's buffer, and a lookup
   compares against all four.
2. A lookup that finds its line in the write-back buffer waits for that write's
   DRAM B and then misses normally. This holds for MAC write-validate too,
   which would otherwise open a second, partly valid copy.
3. Counter lines and nodes are trusted only after a walk has checked the whole
   chain up to a trusted ancestor. A counter-line miss takes the counter
   line's MSHR and reserves MSHRs for every level up to the top at once, or
   waits. Its ancestor search then looks up one level per pass, and the walk
   is granted the MSHRs of all its missing levels at once, out of that
   reservation, when the search finds its anchor. 7 of the 32 MSHRs are kept
   for walks, and MAC misses never take a reserved one, so they cannot starve
   a walk.
4. A walk merges with a fetch of the same ancestor that another demand walk
   already owns. A node's check waits until every leaf fetch below it has
   returned, so a failing node drops its whole chain and the requests waiting on
   that chain fail together. The levels above the failing line have passed
   against a trusted parent and are kept, so a walk anchored on one of them
   goes on.
5. A verified MSHR copy counts as trusted. A line is installed from its MSHR
   once verified, and a dirty victim moves to the write-back buffer in the same
   clock, so an install never waits for a write-back.

Requests
--------

6. The tracker starts a request on a line only after every older request to
   that line has finished, and a posted write keeps its line busy until its
   DRAM B. Same-line requests therefore finish in acceptance order.
7. A write takes its minor in one bank C pipeline pass (see below). Its IV is
   fixed at that moment, before the cipher runs.
8. A read sends its DRAM fetch, its counter lookup and its MAC slot read as
   soon as its line may go, and the read half of a partial write does the same.
   The slot is used only if the counter is nonzero. A counter of zero (major 0,
   minor 0) reads as zeros with no tag check, and its slot answer is dropped,
   even one that failed on a poisoned MAC fill, because the line needs no MAC.
   We ask for both at once for throughput: a cold read then waits for one
   metadata round trip instead of a counter miss followed by a MAC miss. By
   rule 6 every older write to the line has had its MAC write taken by bank M
   before the read starts. Bank M answers a MAC write once it has merged into
   a way, an MSHR copy or an unsent write-back entry, and only that answer
   counts as taken. A write that meets a sent write-back entry waits on that
   entry's list (rule 22), is handed back at the B and sent again, and its line
   stays held in the tracker until then.
9. MAC lines are write-validate. A read that needs a slot missing from a partly
   valid line moves the whole line into an MSHR for the fill, which keeps rule
   1. The fill is merged under the valid mask, and a partly valid line is
   written back with byte strobes on its valid slots only.
10. A poisoned MAC fill merges nothing. The line's valid slots, which may be
    dirty, are installed, and a read waiting on a missing slot fails with
    SLVERR and poison. When a re-encryption read fails this way, the other
    slots of that MAC line stay failed for re-encryption reads until each is
    written, because the rest of the page's reads may reach bank M only after
    the MSHR is released, and a second fetch of the line would pass. This
    holds for every MAC line of the page at once, so a second poisoned MAC
    line does not release the slots of the first. A slot that is still valid
    in a cached copy of the line is answered from that copy.

Dirty evictions
---------------

11. The eviction walk of a dirty counter line or node bumps the line's version
    in its parent wherever the parent is on chip:

    * in a bank C way,
    * in a verified MSHR copy, which is later installed dirty,
    * in the parent's write-back entry, until that entry's own eviction walk
      takes it for its tag,
    * in another eviction walk's buffer, from that walk's claim of the line,
      through its fetch and check, until it asks the line's tag (a join). A
      join taken before the check waits for it and is applied to the checked
      copy, and the joiner's own tag waits for that.

    In every other on-chip state (an unverified MSHR, a write-back entry
    taken for its tag or sent, an eviction buffer already taken for its tag)
    the walk waits, and after the wait it looks up the
    parent again. If the parent is off chip, the eviction walk fetches it into
    its own buffer, checks it, bumps it and writes it straight back with a new
    tag. The same rule applies at every level above, so a line is never
    fetched while any copy of it is on chip. The victim's tag is always
    computed under the bumped version.
12. If a demand walk is still fetching the parent (the MSHR holds it unchecked),
    the eviction walk waits for that check and then bumps the verified copy.
    It does not fetch a second copy or take over the MSHR. A demand walk that
    meets a line in an eviction buffer waits for the B of its write and then
    fetches it.
13. The eviction walk counts itself finished on the B of its victim write,
    not on the state of the write-back slot, because that slot can be refilled
    by a new victim in the clock it frees.
14. A dirty line is never dropped. If the eviction walk's parent fails its check
    (tamper, replay or poison), the line stays in the write-back buffer and the
    walk is retried once. A second failure locks integrity mode down, whatever
    the lockdown setting. If a shared line fails in the holder's check, every
    victim joined to it has failed once, and the same rule holds for each of
    them.
15. A victim refused by a holder that has asked the shared line's tag waits
    until that holder, in the same walk, no longer holds the line and no
    write of it is in flight. It is not sent to bank C again before then.

The walker runs 8 walks at once. 4 walk slots belong to eviction walks, one per
bank C write-back entry, and demand walks take at most the other 4. A waiting
eviction walk looks up its parent again when something it may wait for has
moved (a check passed, a B, a freed or verified MSHR, a victim reaching its
entry), never on a timer.

Rule 3 differs from a grant of the whole chain in one clock only in the counter
line's MSHR, which the search holds from its first miss. No deadlock follows,
for three reasons. First, no search or grant ever waits for an MSHR, because
the reservation covers every level it can still need and nobody else can take
a reserved MSHR. Second, a waiting search holds nothing that an eviction walk
can wait on. An eviction walk bumps a parent, which is a node, and the search
holds no node MSHR until its grant, after which the walk only waits for DRAM.
Third, every wait of a search is on a line at its current level, above the
counter line it holds. A search that only held its nodes level by level would
break the second point (see "Wait lists of bank C" in the microarchitecture
document), which is why the grant still takes all of them at once.

The message model below has not been changed for this. It still takes the
counter line and N0 in one rule, so the early counter-line MSHR and the search
passes in between are argued here but not model-checked.

Rules 11 and 12 make eviction walks wait on demand walks, on each other and on
write-back entries, which looks like a deadlock risk, so here is why it is
safe. A victim never waits for a walk slot, because every bank C write-back
entry has an eviction walk of its own. Then we look at what each wait is for.
Take an eviction walk whose victim is at level k and which waits on a line at
level k + 1 or higher:

* A demand walk's unchecked MSHR. The check depends only on DRAM responses,
  which have reserved read slots, and on that walk's anchor, which is higher
  still.
* A write-back entry taken for its tag, or an eviction buffer taken for its
  tag. The walk holding it has passed its checks and only waits for the mask
  lane, GHASH and DRAM, whose queues have room for every request in flight.
* An eviction buffer that has not passed its check, joined or not. The
  holding walk waits for its own fetches, its own check and, before that, its
  own bump, which looks at lines above the buffered one.

A demand walk that meets an eviction buffer or a write-back entry waits for
a B, and the walk that will send it is one of the cases above. A joiner waits
for its holder's check, and the holder never waits on a joiner. Its tag waits
only for its own mask to be applied, which takes one clock per joined slot. So
each wait points from a line to a line higher in the tree, or to DRAM and the
lanes, and a chain of waits climbs to the on-chip top and cannot close into a
cycle. A joiner that has to be undone because the shared line failed simply
bumps again, and the holder does not wait for that. The eviction model checks
this argument only for the older, narrower join window (see "Models").

Re-encryption
-------------

15. The write that finds its minor at 63 pins its counter line's way and is
    queued at ``sme_rekey``. The pin stops the line from being evicted until the
    page is released, so every counter access of the re-encryption hits.
16. From the clock the page is queued, the tracker holds every request on it
    that has neither sent its DRAM access nor taken a counter. A request that
    has done either finishes first. A write that took its minor finishes its tag
    update and its DRAM B, and a read whose fetch is out finishes its counter
    lookup and its check. When ``sme_rekey`` takes the page, it waits until
    the tracker reports that nothing started on the page is left.
17. ``sme_rekey`` re-encrypts every line but the overflowing one under major +
    1, writes the new tags through bank M, then rolls the counter line (new
    major, zero minors), waits for the B of every line it wrote and releases
    the page. Held requests then start again under the new counters. The
    overflowing write reads its counter without an increment, so it takes
    minor 0 and writes its own line and tag.

For example, take a page whose line 5 sits at minor 7 and whose line 6 sits at
minor 63. A write to line 5 takes minor 8 and enters the cipher, and on the
next clock a write to line 6 overflows. The write to line 5 has taken a
counter, so it is not held. It writes its ciphertext and MAC slot and gets its
B, and only then does ``sme_rekey`` read line 5, now at minor 8 in both the
counter line and DRAM.

Keys and region builds
----------------------

18. A key update stalls new bursts of its key ID and is applied once the lines
    of that key ID and any running re-encryption have finished.
19. A region build starts after the same drain for every integrity key ID. It
    then starts no new eviction walk and waits until the running eviction walks
    and the write-backs already sent have their B. Then it invalidates both
    banks, the MSHRs and the write-back buffer without writing anything back,
    which drops dirty victims still queued. Only then is the first build write
    issued.

A build and a commit of the internal key are pending from their request on.
No counter prefetch is issued while either is pending, and neither commits
until every walk slot and MSHR is idle, so a fill fetched before it is never
checked after it (counterexample 27).

Wait lists
----------

A cold page sends 64 counter lookups into bank C and 64 slot reads into bank
M, and all but the first of each group meet an MSHR. They wait in lists
threaded through a table indexed by tracker entry (a next pointer, the slot in
the metadata line and, in bank C, the increment flag). Each MSHR and each
write-back entry has a head and a tail, and there is one retry list per bank.
A tracker entry is on at most one list, so every entry can wait at once and
the request port never closes for lack of room.

20. A counter request or MAC slot read whose lookup meets an MSHR in D is
    appended to that MSHR's list. Once the MSHR holds a trusted line (a
    verified counter line, or a MAC fill merged under its valid mask), it
    answers the list in order, one request per clock, from its own copy. A
    read takes the major and its minor, or its MAC slot. A counter write takes
    minor + 1, which is written into the copy, so the next write on the list
    sees it.
21. A counter write whose minor is already 63 is answered as an overflow and
    ends the list. The requests still on the list go back to the tracker
    unanswered, and the re-encryption hold takes them as requests without a
    counter. Only those go back: a request appended after the overflow's
    answer is answered from the copy, as a pinned way would answer it. A read
    whose DRAM fetch is out is sent again at once and cannot be held, so if
    it were handed back too it would keep the list from emptying, and the
    line would never be installed. A failed fill answers every request on its
    list with a failure.
22. A request that meets a write-back entry waits on that entry's list (a MAC
    write into an entry not yet sent merges instead, see rule 23). Metadata
    writes are posted, so the entry is freed when its write is sent, and its
    list moves with the line address into the posted-write table, which keeps
    both until the B. A request that meets a line in that table waits on its
    list, and at the B every request on it goes back to the tracker and is
    sent again with its own fields. A request whose lookup met the entry in C
    and reaches D after the send or the B is sent again in the same way. A
    lookup that ignores the table fetches the old image (counterexample 26).
    If the entry's eviction walk
    fails a second time, every request on its list is answered with SLVERR and
    poison, and a later lookup that meets the stuck entry fails at once.
23. MAC writes never wait on an MSHR. A MAC write merges into the copy it meets
    (a way, an MSHR copy under its valid mask, or a write-back entry not yet
    sent) and only then counts as taken, so its DRAM write may go and its
    tracker entry is freed and can be reused at once. Only a MAC write that
    meets a posted write waits, on its list, keeping its tracker entry. A poisoned MAC fill installs exactly the merged slots, and
    only reads of other slots fail.
24. A miss that cannot start (no free MSHR, or in bank C no walk slot) is put
    on the retry list. Whenever a miss could start again (an MSHR free and, in
    bank C, a walk slot free) and no re-lookup is already in P to D, P takes
    the head of the retry list ahead of new requests. A re-lookup that misses
    again goes back on the retry list. A failed MSHR (in bank M a poisoned MAC
    fill) keeps its line and fails every lookup that meets it until the retry
    list has been sent again, without credits, up to the tail it had at the
    failure, and those requests have come back to D. Only then is it freed.
25. The install of a drained MSHR, and the last pass of a failed one, go
    through P, T, C and D like a lookup. At D the MSHR is freed only if its
    list is still empty and no lookup of its line is in T or C. Otherwise the
    pass changes nothing, the MSHR answers the requests that were appended
    meanwhile and then sends its install again. An append decided in D is
    written into the list table a clock later, so the pass also counts an
    append still on its way to the MSHR's list as an entry (counterexample
    22).
26. D acts on the compare that C made one clock earlier, corrected for the
    lines that the previous decision moved: a line that was given an MSHR, a
    line written into the way (an install or a MAC write-validate), and the
    victim that went to the write-back buffer or was dropped clean. The tag
    write of D is also forwarded into the set read for the lookup in T and the
    one leaving P.
27. A failed fill (a counter line whose walk fails, or a MAC line that comes
    back poisoned) records how far the retry list reaches and keeps its MSHR
    until the retry list has been sent up to that point. Those re-lookups go
    at P ahead of new requests and do not wait for a free MSHR or walk slot,
    because the held MSHR may be the only release left (counterexample 24).
    A lookup that meets the held MSHR is appended to its list and answered
    from it: in bank C with a failure, in bank M from the slots that writes
    merged, or with a failure for the others. MAC writes go on merging into
    a held MAC MSHR, and its last pass installs the merged slots
    (counterexample 25). The failure is logged once, for the fill, and no
    request that waited for it fetches the line again (counterexample 23).
28. A prefetch pass goes through P to D like a lookup but carries no tracker
    entry. If D finds its line anywhere (a way, an MSHR, the write-back buffer
    or the posted-write table), the pass does nothing. If it misses and an
    MSHR and a walk slot are free, it starts a fetch with an empty list, and
    otherwise it is dropped. It never goes on a list or the retry list.
    Requests that meet its MSHR wait on its list as on any other, and a
    prefetch in T or C holds an install of its line like a lookup (rule 25).
    A prefetch whose fill fails follows rule 27 and logs only if it fails a
    request.

Rule 24 differs from sending one re-lookup per released MSHR or walk slot. A
release can be spent on a request that no longer needs it, for example a slot
read whose MAC line was meanwhile written into a way by a MAC write. The
requests behind it on the retry list then wait for a release that never comes
(counterexample 20).

For example, take a read of line A whose counter line sits in an MSHR with an
empty list, and whose install is in D. A second read of A that is in C has
compared the MSHRs and found it there. If D freed the MSHR, the read would be
appended in the next clock to an MSHR that no longer exists and would never
be answered (counterexample 16). By rule 25 the install changes nothing, the
read is appended and answered from the copy, and the install goes again.

Bank C pipeline
---------------

A counter update reads a 64-bit column, changes one minor (or one version) and
writes the column back. A column holds about ten 6-bit minors, so the 64 writes
of a sequential page stream hit the same column on back-to-back clocks, and the
pipeline forwards instead of stalling.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - Lookup
     - Set read, tag compare and decision in stages P, T, C and D, one line
       per pass against the ways, the MSHRs and the write-back buffer. Read of the
       column is issued. Tags, the dirty bit and a fill's victim change in the
       decision clock.
   * - Read
     - Column data from ``sme_ram_1r1w``.
   * - Modify
     - Forwarding, then the increment. A fill assembles its victim copy here and
       hands it to its write-back entry.
   * - Write
     - Column (or whole line, for a fill) written to the RAM.

The RAM returns the old contents when a read meets a write of the same address,
so an update misses the writes of the clock of its lookup and of the next two
clocks. The modify stage therefore takes each column from the youngest of
three sources: the operation in the write stage, then the writes of one and
two clocks before. A source matches on way and column, and a fill matches every
column of its way. A fill's victim copy uses the same forwarding, so an
increment still in flight reaches the write-back buffer.

The dirty bit is set at lookup, not at write. A fill that looks up right behind
an increment then sees its victim dirty and writes it back.

The pipeline stalls in one case only. A fill waits at lookup until it has a
victim way that is not pinned and, if the victim is dirty, a free write-back
entry. There is no stall for an increment that follows an update or a fill of
the same line.

Decisions
---------

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Question
     - Decision
     - Reason
   * - Which requests does the page hold catch?
     - Those that have neither sent their DRAM access nor taken a counter (rule
       16).
     - Holding a write that took its minor fails the re-encryption check
       (counterexample 1). Holding a read whose fetch is out fails the read
       (counterexample 2).
   * - Dirty victim whose parent a demand walk is still fetching
     - The eviction walk waits for that check (rule 12).
     - Both waiting and taking over the MSHR pass the model. Waiting keeps one
       owner per MSHR and spares the demand walk a second fetch of the parent.
   * - Counter line of a page waiting for re-encryption
     - Pinned from the overflow to the release (rule 15).
     - Re-encryption reads the counters it replaces, and an eviction in between
       would need a walk while the page is held.
   * - Second region build without reset
     - Drain, let running evictions finish, then invalidate without write-back
       (rule 19).
     - Skipping the drain leaves a write-back in flight over the build
       (counterexample 3). Keeping the cache leaves old trusted lines
       (counterexample 4).
   * - Eviction walk whose parent fails
     - Keep the line, retry once, then lock down (rule 14).
     - Dropping the line rolls its counters back (counterexample 5).
   * - When does the eviction walk finish?
     - On the B of its victim write (rule 13).
     - Watching the slot deadlocks (counterexample 6).
   * - Partly valid MAC line that needs a fill
     - The line moves into the MSHR for the fill (rule 9).
     - Filling into the way next to an MSHR copy would make two copies.
   * - Poisoned MAC fill
     - Install only the valid slots, fail the waiters (rule 10).
     - The valid slots can be the only copy of recent tags.
   * - Node check
     - Waits for the leaf fetches below it (rule 4).
     - A failure then drops the whole chain at once, with no leaf left in
       flight.
   * - Forwarding window and dirty bit
     - Write stage plus two earlier writes, dirty at lookup.
     - Fewer sources lose updates (counterexample 7). A late dirty bit drops a
       dirty victim (counterexample 8).
   * - Walk slots shared by demand and eviction walks
     - Demand walks leave a slot for every eviction walk that can run (4 of
       8, one per bank C write-back entry).
     - One spare slot deadlocks (counterexample 10), and all slots to demand
       walks deadlock too (counterexample 15). Keeping one spare slot and
       making a waiting eviction walk give its slot back also passes the
       model, and would leave 7 slots to demand walks.
   * - Victim whose first off-chip ancestor is in another eviction walk's
       buffer
     - Join once that copy has passed its check and until its hash starts,
       otherwise wait for its B.
     - A join after the hash loses the bump (counterexample 11). The model
       joins only after the check. The RTL also takes joins from the claim
       and fails its joiners with a failed check (rules 11 and 14), which the
       model does not cover.
   * - Bump into a node's write-back entry
     - Only until the entry's own walk takes it for its tag, then wait for
       the B.
     - The old limit, until the write is sent, loses the bump
       (counterexample 12).
   * - Ancestor higher up in another eviction walk's buffer
     - Join or wait, never a second fetch.
     - A second fetch makes two copies (counterexample 13).
   * - Demand walk meeting a line in an eviction buffer
     - Wait for its B.
     - Fetching it from DRAM makes a second, stale copy (counterexample 14).
   * - When is an MSHR freed after its install?
     - At D, with its list empty and no lookup of its line in T or C (rule
       25).
     - Freeing it while a lookup in C has matched it loses that lookup
       (counterexample 16).
   * - Append on its way to the list table when the install reaches D
     - Counted as an entry of the list (rule 25).
     - Otherwise the append lands on a freed MSHR (counterexample 22).
   * - Requests on the retry list when a fill fails
     - The failed MSHR is held until the retry list has passed the point it
       recorded, and those re-lookups need no free MSHR or walk slot (rule
       27).
     - Freeing it at once fetches and logs the line a second time
       (counterexample 23). Waiting for a release hangs (counterexample 24).
   * - MAC writes into a held poisoned MSHR
     - Merged, and installed by its last pass (rule 27).
     - Dropping the MSHR loses a tag that was answered OKAY (counterexample
       25).
   * - Lookup of a line whose write-back was sent
     - Waits on the posted-write table's list until the B. One that met the
       entry in C and reaches D after the send is handed back (rule 22).
     - Fetching before the B brings the old image (counterexample 26).
       Following the entry into the table from D would also pass, but the
       hand-back reuses the path of a B between C and D.
   * - Failed prefetch
     - Held like any failed fill, and logged only if it fails a request (rule
       28).
     - A prefetch has no request of its own, so a failure that nobody
       waited for is left to the demand fetch that follows.
   * - Prefetch under a pending build or internal-key commit
     - No prefetch is issued, and the commit waits until every walk slot and
       MSHR is idle (rule 19).
     - A fill from before the commit is otherwise checked after it
       (counterexample 27).
   * - Lookup in C whose line the decision in D moves
     - D corrects the compare for the lines the previous decision moved,
       victims included (rule 26).
     - Without the victim, a read is answered from the way after another line
       replaced it (counterexample 17).
   * - MAC write that meets an MSHR
     - Merge into the copy, never wait on the list (rule 23).
     - A listed write whose tracker entry is freed leaves a stale entry on
       the list, which a reuse then puts on a second list (counterexample
       18).
   * - When does the retry list go again?
     - Whenever a miss could start and no re-lookup is in flight (rule 24).
     - Waking it only on a walk slot release hangs bank M (counterexample
       19), and one re-lookup per release hangs too (counterexample 20).
   * - Requests on the list of a stuck write-back entry
     - Answered with SLVERR and poison when the walk fails the second time
       (rule 22).
     - Otherwise they wait forever (counterexample 21).

Models
------

``dv/murphi/run.sh <build dir>`` generates each model with rumur, compiles it
with ``cc -O2 -mcx16`` and runs it on one thread (``MODEL_THREADS`` gives
more) with a 5-minute limit. ``make model`` calls it with ``build/model``. The
script fails if a model reports an error, misses a cover point, does not build
or does not finish, and it also fails if a rejected rule is not caught. The
whole run stays outside CI.

The message, eviction and pipeline models keep values relative to the
committed ones rather than as numbers. A counter line copy is either current or
stale, a data image or MAC slot is current, stale, written for the next major
by a running re-encryption, or junk, and a node version is equal to, behind or
one ahead of its child's newest DRAM image. The models check the same orderings
as with numbers, and the state count no longer grows with the counter values.
The wait-list model keeps small numbers instead, because it checks that no
minor is taken twice.

The message model (``sme_meta_msg.m``) has these parts:

* data lines L0 and L1 on page P0 and L2 on page P1, with MAC lines M0 (L0, L1)
  and M1 (L2),
* counter lines C0 and C1 under one node N0, whose version sits in the on-chip
  top,
* bank C with two ways in one set and bank M with one way,
* 3 MSHRs with one kept for walks, 2 demand walks, one eviction walk with a
  one-line buffer and a 2-entry write-back buffer,
* two tracker entries, each a read or a full-line write.

The minor counter is modelled as zero, middle or top, and an increment from the
middle may stay or reach the top. A 2-bit minor is one of these behaviours.
Only L1 can reach the top, and the major stops at 1, so each run has at most
one re-encryption. DRAM answers each metadata read with its newest image, any
older image or poison, up to a per-run number of attacks. Data lines are always
answered honestly. A response that its receiver does not expect is an error, and
so is freeing a slot that still has a DRAM response owed.

Checked properties:

* ownership: one on-chip copy of each metadata line,
* data: trusted counter lines hold the committed value, clean lines match DRAM,
  versions never go back, a bumped version has its child write in flight, cached
  lines have a verified ancestor chain, no write increments a stale counter, no
  metadata tag is written under a used version, no old image is accepted, and no
  check fails without an attack or a key change,
* order: same-line requests finish in acceptance order, and no request runs
  under two keys,
* deadlock: a state in which every enabled rule only waits is reported. In the
  lockdown configuration rumur also proves that each state can drain.

The full model is too large for 5 minutes, so it runs as seven configurations.

.. list-table::
   :header-rows: 1
   :widths: 16 44 40

   * - Configuration
     - Setting
     - What it adds or leaves out
   * - tree
     - MAC slots in an on-chip table, one attack per run, no overflow
     - Walks, merges, dirty evictions, retry after one failure
   * - hold
     - Bank C warm with C0, C1 and N0, no attack
     - Re-encryption holds. No walks or evictions.
   * - evict
     - Line X of another subtree can be installed while a demand walk runs, no
       attack, no overflow
     - Rule 12. In a one-node tree no install can evict a dirty counter line
       while N0 is being fetched, so X stands in for the rest of the set.
   * - lockdown
     - One tracker, two attacks, drain proof
     - Retry and lockdown
   * - mac
     - Bank M with one way, bank C warm with three ways
     - MAC misses, fills, poison and write-backs. No counter evictions or walks.
   * - update
     - One key update, no attack, bank C warm
     - Key drain with re-encryption. New requests stop after the update. No
       walks or evictions.
   * - build
     - One region build, no attack, no overflow
     - Build drain and invalidation. New requests stop after the build.

The configurations are cut to fit 5 minutes on one thread. A tree
configuration with the overflow took 346 s for 3,244,250 states, update and
build configurations with more traffic had about 2.8 million states each, a
hold configuration with a cold tree and three ways took 248 s, and the MAC
configuration with three trackers had 1,964,990 states, so it has two. So no
pass run has an overflow together with a walk, an eviction or an attack, and
no key update meets a walk. The rejected hold rules still run with the defaults
(cold tree, overflow, one attack) and stop on their errors well inside the
limit.

The pipeline model (``sme_meta_pipe.m``) steps the four stages of bank C one
clock per rule, with the RAM read returning old data. It has three lines in one
set of two ways, and each line has three minors in two columns (minors 0 and 1
share a column). It also has one MSHR whose fill arrives already verified, a
one-entry write-back buffer and at most one pinned way. Each clock takes an
increment, a fill or nothing. The model checks that no increment reads an old
value, that a line has one copy, that a line off chip or clean in a way is
current in DRAM, that write-back entries are current, and that a drained bank
holds current lines. The deadlock check is the same as in the message model.
On one thread the model with a pinned way had reached 1.8 million of its
4,326,041 states after 200 s, so ``pipe`` runs with ``PINS`` off. A fill's wait for an
unpinned victim is then checked only in the message model.

Eviction model
~~~~~~~~~~~~~~

The eviction model (``sme_meta_evict.m``) runs several eviction walks at once,
side by side with demand walks that share their walk slots, as the walker does
with its 4 eviction walks and 4 demand walks. Its counterexample 10 decided
that split. It has no requests,
MAC lines, re-encryption or keys. A write just makes a cached counter line
dirty and its DRAM image stale, and DRAM always answers honestly. The model
has these parts:

* one of the three trees below, with N0's version in the on-chip top,
* bank C with one set of one way, a 3-entry write-back buffer and 2 eviction
  walks, each with a buffer for every node of its chain,
* one MSHR per line for demand walks, which are granted all their missing
  levels at once and wait on a line in the write-back buffer or in an eviction
  buffer,
* demand walks for lines of other subtrees, which hold a walk slot until they
  install a clean line into the set and so push victims out,
* 3 walk slots shared by demand and eviction walks (the one-level tree has
  2 ways, 3 eviction walks and 5 slots).

.. list-table::
   :header-rows: 1
   :widths: 14 36 50

   * - Tree
     - Lines
     - What it shows
   * - one level
     - C0 and C1 under N0
     - Victims that share an off-chip parent join one walk.
   * - fork
     - C0 under N1, C1 under N2, N1 and N2 under N0
     - Victims with different parents meet at N0 in another walk's buffer. A
       walk holds two fetched levels, and a child bumps a node's write-back
       entry while that node's own walk climbs.
   * - chain
     - C0, C1 and C2 under N1, N1 under N0
     - An eviction walk waits for a demand walk's check of N1 while that check
       waits for N0's write-back.

An eviction walk climbs one level per step. Its bump goes into the first
ancestor it finds in a way, a verified MSHR, a write-back entry whose own walk
has not yet taken it for its tag, or another walk's buffer that has passed its
check and is not hashed yet (a join). Any other copy on chip makes it wait. An
ancestor that is nowhere on chip is fetched into the walk's own buffer, and
the walk looks one level higher. Once the bump has a place, the walk checks its
fetched levels top down, bumps each one in the level above and sends the
victim. Its buffered levels take joiners until it hashes them, one at a time in
any order. A node victim's entry is taken for its tag in that step and sent in
a later one, so the model has the window between hash and send that
counterexample 12 needs.

Demand walks leave a walk slot for every eviction walk that can run, so with
3 slots and 2 eviction walks one demand walk runs at a time. Counterexample 10
shows why a single spare slot is not enough. The ``SLOT_RULE`` setting 3 keeps
the single spare slot and instead makes an eviction walk that has to wait give
back its slot, its fetched levels and its walk, while its victim waits in the
write-back buffer.

Besides the checks of the message model that apply here (one on-chip copy,
trusted counter lines, clean lines, versions never going back, a bumped
version with its child write in flight, verified ancestor chains and no tag
under a used version), the eviction model checks these:

* one on-chip copy counts every eviction walk's buffer,
* no version bump is lost: once a line's tag is taken, the copy of its parent
  that will reach DRAM next carries the line's bump,
* walk slots are never overbooked,
* deadlock: rumur's check, and a proof that every state can drain to one with
  no walk, MSHR or write-back entry,
* a cover point for each case of the rules: a join, a wait for another walk's
  fetch, a wait for a hashed buffer, a bump into a node's write-back entry
  before its hash (also while its own walk climbs), a wait for a hashed entry,
  a wait for a demand walk's check, a demand walk waiting for an eviction
  buffer, an eviction walk running while demand walks hold every slot they may,
  and a victim waiting for a slot. Where two demand walks run in the chain,
  the case of counterexample 10 has a cover point too.

.. list-table::
   :header-rows: 1
   :widths: 26 16 58

   * - Run
     - Tree
     - Setting
   * - evict
     - fork
     - Defaults
   * - evict_chain
     - chain
     - Defaults
   * - evict_one_level
     - one level
     - 2 ways, 3 eviction walks and 5 slots, so two demand walks run

Each rejected rule below must stop the model on the named check.

.. list-table::
   :header-rows: 1
   :widths: 26 16 34 24

   * - Run
     - Tree
     - Rejected rule
     - Caught by
   * - evict_join_after_hash
     - one level
     - A victim joins a shared line after its hash.
     - no version bump lost
   * - evict_bump_hashed_entry
     - fork
     - A bump goes into a node's write-back entry until it is sent, even
       after its own walk hashed it.
     - no version bump lost
   * - evict_second_copy
     - fork
     - An eviction walk does not look in the other walks' buffers.
     - one on-chip copy
   * - evict_demand_fetch
     - fork
     - A demand walk does not look in the eviction buffers.
     - one on-chip copy
   * - evict_demand_all_slots
     - fork
     - Demand walks may take every walk slot.
     - deadlock
   * - evict_one_spare_slot
     - chain
     - Demand walks leave one slot, as the draft rules had it.
     - deadlock

The eviction model was cut down to run in 5 minutes. A second way and a fourth
walk slot in the two-level trees each ran past the limit, so those trees have
one way, 2 eviction walks and 3 slots (the engine has 8 slots and 4 eviction
walks). With one demand walk the chain cannot reach the case of
counterexample 10 under the settled split. The chain with ``SLOT_RULE`` set to
3 reaches it with a rule that passes (``evict_chain_slot_back``, 815,689
states), but on one thread it took 300 s, so it left ``run.sh``. It checks a
rule that the design did not take. The chain with 4 slots and a 2-entry
write-back buffer under the settled split (two demand walks, so the case of
counterexample 10 is reached) was run once by hand on the same model and
passed with every cover point hit (1,327,557 states, 179 s). It is not in
``run.sh`` because it comes too close to the limit on a loaded machine.

Wait-list model
~~~~~~~~~~~~~~~

The wait-list model (``sme_meta_wait.m``) steps the lookup stages P, T, C and
D of one bank clock by clock, with the wait lists, the fill answers and the
installs. It runs as bank C (counter lines, increments, walks that can fail,
eviction walks that can fail twice) or as bank M (MAC lines, write-validate,
poisoned fills). It has these parts:

* metadata lines X0 and X1 in one set of one way, each with two slots,
* one MSHR, one write-back entry, and in bank C one walk slot,
* three tracker entries, each a read or a counter write in bank C, or a
  slot read or a MAC write in bank M, and four requests per run,
* a list per MSHR, per write-back entry and per posted write, and the retry
  list, each an ordered list of tracker entries,
* a one-clock register between D and the list table for MSHR appends,
* a posted-write table with one entry per line,
* one attacked line per run. In bank C the attack is a replay, so every
  fetch of that line fails until the line is written again, and in bank M it
  is controller poison. In bank C one eviction walk can also fail twice,
* in the prefetch run, one prefetch pass of either line and one build or
  internal-key commit, which is requested once every tracker entry is free
  and starts a new tree of zero lines.

The minor counter has the values 0 and 1, so the second write of a slot
overflows. A MAC slot holds the number of writes merged into it. A fill, a
B, a send and an eviction walk's failure each happen between clocks, in any
order. Each clock takes a new request, the head of the retry list, an
install, a prefetch pass or nothing into P, and a fill list answers one
request in the same clock. The model checks these:

* one on-chip copy of each line, counting the way, the MSHR and the
  write-back entry,
* no tracker entry on two lists, every listed entry waiting, and every
  waiting entry on exactly one list,
* an answer or hand-back reaches only an entry that waits for it, so no
  request is answered twice, and the lists answer in append order,
* a read returns the committed value, an increment reads the committed
  counter, no (line, slot, minor) is used twice, a fill brings the committed
  value and a line off chip is current in DRAM, so no minor is lost,
* a lookup that D acts on still finds its line where C saw it, and an
  append still finds its MSHR when it reaches the list table,
* no request that waited on the retry list when a fill failed fetches that
  line again, so one failed fetch gives one log entry,
* no fill fetched before a build or internal-key commit is checked after it,
* deadlock: rumur's check, and a proof that every state can reach one with
  every tracker entry free,
* a cover point for each case of the rules: two answers from one list, an
  overflow with requests behind it, a failed fill with a list, a read of a
  missing and of a merged slot after a poisoned fill, a MAC write merged into
  an MSHR copy with a list and into an unsent write-back entry, a MAC write
  waiting on a posted write, a partly valid line moved into the MSHR, an
  install held by a lookup in T or C or by an append in flight, a lookup
  behind an install that sees the way, a re-lookup from the retry list, a
  failed fill held for the retry list and for a request of its own line, a
  lookup meeting a stuck entry, a B between C and D, a lookup in C whose line
  is a victim or a write-validate install, a prefetch that fetches, one that
  finds its line and one that is dropped, and a build pending with a fetch in
  flight.

.. list-table::
   :header-rows: 1
   :widths: 26 16 58

   * - Run
     - Bank
     - Setting
   * - wait_c
     - C
     - Defaults
   * - wait_m
     - M
     - No stuck entry, because bank M has no eviction walk
   * - wait_prefetch
     - C
     - One prefetch pass and one build, no stuck entry, two tracker entries
       and three requests

.. list-table::
   :header-rows: 1
   :widths: 26 10 38 26

   * - Run
     - Bank
     - Rejected rule
     - Caught by
   * - wait_free_under_lookup
     - C
     - The MSHR is freed at D with its list empty, whatever is in T and C.
     - lookup met an MSHR that no longer holds its line
   * - wait_victim_unseen
     - C
     - D does not correct the compare for the victim of the previous
       decision.
     - way hit on a line that has left the way
   * - wait_mac_write_listed
     - M
     - A MAC write that meets an MSHR waits on its list, and its entry is
       freed.
     - every listed entry waits
   * - wait_retry_on_walk
     - M
     - The retry list goes again only when a walk slot is released.
     - deadlock
   * - wait_retry_per_release
     - M
     - One re-lookup per released MSHR or walk slot.
     - deadlock
   * - wait_stuck_keeps_list
     - C
     - A stuck write-back entry keeps its list.
     - deadlock
   * - wait_append_unseen
     - C
     - An install frees its MSHR without counting the append in flight.
     - an append reached an MSHR that was freed
   * - wait_failed_freed
     - C
     - A failed MSHR is freed once its own list is answered.
     - logged twice
   * - wait_held_on_credit
     - C
     - The failed MSHR is held, but the retry list waits for a free MSHR
       and walk slot.
     - deadlock
   * - wait_held_mac_dropped
     - M
     - A held poisoned MAC MSHR is freed without installing.
     - a line off chip is current in DRAM
   * - wait_posted_unseen
     - C
     - Lookups do not compare the posted-write table.
     - fill brought an old value
   * - wait_prefetch_over_build
     - C
     - Prefetch goes on under a pending build, which waits for no fetch.
       Settings as wait_prefetch.
     - checked after it

The prefetch run was cut down. With two prefetch passes, three tracker
entries and four requests it ran past 5 minutes, so it has one pass, two
entries and three requests. The stream detection that chooses the prefetched
line is not modelled: any line may be prefetched in any clock. A prefetch
starts its fetch when an MSHR and a walk slot are free, without the margin
of one more walk slot and one chain of MSHRs that the design keeps, which in
a model with one MSHR would never be met.

The models leave these out:

* partial writes and their read-modify-write,
* AXI response order per ID (a read counts as finished at its check),
* more than one integrity key ID, and re-encryption under the key ID recorded
  in each MAC slot,
* the hold from the clock a page is queued (the models hold from the clock
  ``sme_rekey`` takes it, which is later), and the overflowing write taking
  minor 0 after the release instead of inside the re-encryption,
* deeper trees, more sets, and more than one page waiting for re-encryption,
* in the message and pipeline models, several eviction walks,
* in the eviction model, attacks and poison (so retry and lockdown with several
  walks are not checked, and a victim joins only a line that has passed its
  check), MSHR limits, requests, MAC lines, re-encryption and keys,
* in the eviction model, the order of installs (any order, not top down) and
  the release of a demand walk's slot, which comes when its counter line is
  installed,
* arbitration between waiting walks (the drain proof shows that each state can
  drain, not that a given arbiter drains it),
* reset in mid-operation,
* MAC and counter evictions in one run,
* in the message model, traffic after the first key update or build, and in
  every model a key update together with a build,
* the posted-write table of data writes, which is folded into the tracker
  entry (a write keeps its entry until its B),
* in the message and eviction models, posted metadata writes. A write-back
  entry and an eviction buffer there are held until the B, so only the
  wait-list model checks a lookup or prefetch that meets a posted write,
  and no model checks a walk or join that meets one,
* in the eviction model, the join rules of ``sme_walk`` as they now stand.
  The model still joins only between the holder's check and its hash. A join
  taken from the holder's claim through its fetch, the join mask applied to
  the checked copy, a join in flight between the bank and the walker when
  the holder asks the tag, a failing holder with joined victims, and the
  level condition of a refused join (the holder's slot and generation and
  the write in flight) are argued in "Dirty evictions" and not
  model-checked,
* in the pipeline model, reads and the whole-line counter write of a
  re-encryption, which use the same forwarding as increments and fills.
* in the wait-list model, the stages R, M and W (the pipeline model checks
  their forwarding), more than one MSHR, write-back entry or way, several
  lists answering in one clock, the re-encryption that follows an overflow,
  and the tracker's own order rules (every request is independent). Only
  MSHR appends pass through the register in front of the list table.
  Appends to a write-back list, a posted-write list or the retry list land
  in D,
* in the message and eviction models, the wait lists. A request in the
  message model takes its counter from a way after the install, as before
  the lists.

Results
-------

These figures come from one ``make model`` run with rumur 2025.02.02 on one
thread. The whole script took 30 minutes on a machine shared with other jobs
(load average 11 to 17 on 8 cores), and the longest run, ``msg_tree``, took
205 s. A rejected rule passes when the model stops on the expected error. Its
state count is where the search stopped.

The second table below is from that run, before the wait-list model gained
the registered append, posted writes, held failed fills, prefetch and
builds. The current model has had one whole ``make model`` run, on one
thread at a load average of 12 to 18 on 8 cores, and it did not pass. Its
wait-list runs gave these:

.. list-table::
   :header-rows: 1
   :widths: 28 14 16 10 32

   * - Run
     - States
     - Rules fired
     - Time (s)
     - Result
   * - wait_c
     - 1,491,579
     - 3,769,744
     - 280
     - pass
   * - wait_m
     - 842,543
     - 2,218,420
     - 168
     - pass
   * - wait_prefetch
     -
     -
     - 300
     - fail, did not finish
   * - wait_free_under_lookup
     - 402,208
     - 969,080
     - 48
     - caught, counterexample 16
   * - wait_victim_unseen
     - 1,296,636
     - 3,242,850
     - 128
     - caught, counterexample 17
   * - wait_mac_write_listed
     - 8,183
     - 14,867
     - 1
     - caught, counterexample 18
   * - wait_retry_on_walk
     - 632,127
     - 1,623,180
     - 65
     - caught, counterexample 19
   * - wait_retry_per_release
     - 811,876
     - 2,129,769
     - 81
     - caught, counterexample 20
   * - wait_stuck_keeps_list
     - 1,402,869
     - 3,501,709
     - 135
     - caught, counterexample 21
   * - wait_append_unseen
     - 291,207
     - 670,544
     - 28
     - caught, counterexample 22

``wait_prefetch`` finished with 2,266,562 states and no error when rumur ran
it with its default thread count, but that is not the setting of
``run.sh``, so it counts as a failed run until it is cut down further.
The
other five new rejected rules each stopped on their named error in a run of
the same model with rumur's default thread count: ``wait_failed_freed``
at 252,015, ``wait_held_on_credit`` at 235,389, ``wait_held_mac_dropped`` at 94,456, ``wait_posted_unseen`` at
245,560 and ``wait_prefetch_over_build`` at 6,823. In the same whole run the
unchanged ``msg_evict_takeover`` did not finish in 300 s (154 s in the table
below), while ``msg_tree``, ``msg_hold``, ``msg_evict``, ``msg_lockdown``,
``msg_mac``, ``msg_update`` and ``msg_build`` passed with the state counts
below.

.. list-table::
   :header-rows: 1
   :widths: 28 14 16 10 32

   * - Run
     - States
     - Rules fired
     - Time (s)
     - Result
   * - msg_tree
     - 1,120,512
     - 3,921,017
     - 205
     - pass
   * - msg_hold
     - 4,466
     - 10,034
     - 0
     - pass
   * - msg_evict
     - 1,090,396
     - 4,134,763
     - 119
     - pass
   * - msg_evict_takeover
     - 1,304,512
     - 5,065,029
     - 154
     - pass (the alternative to rule 12)
   * - msg_lockdown
     - 313,694
     - 830,637
     - 34
     - pass, drain proved
   * - msg_mac
     - 174,705
     - 464,626
     - 17
     - pass
   * - msg_update
     - 8,952
     - 22,450
     - 1
     - pass
   * - msg_build
     - 974,029
     - 3,601,324
     - 101
     - pass
   * - msg_hold_until_sent
     - 150,571
     - 412,446
     - 13
     - caught, counterexample 1
   * - msg_hold_until_counter
     - 617,760
     - 1,864,377
     - 56
     - caught, counterexample 2
   * - msg_build_no_drain
     - 11,722
     - 29,750
     - 1
     - caught, counterexample 3
   * - msg_build_keep_cache
     - 6,122
     - 15,258
     - 1
     - caught, counterexample 4
   * - msg_evict_drop_dirty
     - 3,023
     - 5,502
     - 0
     - caught, counterexample 5
   * - evict
     - 486,620
     - 2,100,520
     - 108
     - pass, drain proved
   * - evict_chain
     - 587,639
     - 2,400,338
     - 127
     - pass, drain proved
   * - evict_one_level
     - 82,780
     - 483,528
     - 25
     - pass, drain proved
   * - evict_join_after_hash
     - 4,644
     - 15,938
     - 1
     - caught, counterexample 11
   * - evict_bump_hashed_entry
     - 4,933
     - 13,365
     - 1
     - caught, counterexample 12
   * - evict_second_copy
     - 19,778
     - 62,015
     - 3
     - caught, counterexample 13
   * - evict_demand_fetch
     - 1,066
     - 2,417
     - 1
     - caught, counterexample 14
   * - evict_demand_all_slots
     - 199,497
     - 794,889
     - 37
     - caught, counterexample 15
   * - evict_one_spare_slot
     - 208,812
     - 772,076
     - 31
     - caught, counterexample 10
   * - pipe
     - 1,460,590
     - 11,657,186
     - 115
     - pass
   * - pipe_forward_write_only
     - 188
     - 289
     - 0
     - caught, counterexample 7
   * - pipe_dirty_at_write
     - 63
     - 99
     - 0
     - caught, counterexample 8
   * - pipe_fill_no_forward
     - 1,852
     - 2,826
     - 0
     - caught, counterexample 9
   * - wait_c
     - 1,210,037
     - 2,996,251
     - 91
     - pass, drain proved
   * - wait_m
     - 757,243
     - 1,959,574
     - 48
     - pass, drain proved
   * - wait_free_under_lookup
     - 319,803
     - 809,732
     - 12
     - caught, counterexample 16
   * - wait_victim_unseen
     - 1,017,776
     - 2,505,582
     - 40
     - caught, counterexample 17
   * - wait_mac_write_listed
     - 8,167
     - 14,835
     - 0
     - caught, counterexample 18
   * - wait_retry_on_walk
     - 561,755
     - 1,428,986
     - 21
     - caught, counterexample 19
   * - wait_retry_per_release
     - 718,894
     - 1,855,650
     - 28
     - caught, counterexample 20
   * - wait_stuck_keeps_list
     - 1,116,728
     - 2,735,401
     - 44
     - caught, counterexample 21

Counterexamples
---------------

Each case below is a model trace cut down to a sequence that a directed
top-level test can drive. Lines A and B share page P, and line C is on another
page under the same node.

1. **Hold catches a write that took its minor.** Write A twice and write B until
   its minor is 63. Write A again and stall it between its counter update and
   its DRAM write (for example with DRAM write backpressure), then write B. If
   the hold catches the write to A, re-encryption checks A's old ciphertext
   against the new minor and logs a false re-encryption failure. Expected: the
   write to A gets its B first, A reads back its last data, and no error is
   logged.
2. **Hold catches a read whose fetch is out.** Write A once and write B until
   its minor is 63. Evict P's counter line, then read A and right behind it
   write B, so that both wait on one walk. If the hold catches the read after
   its fetch, the read later checks the old ciphertext under major + 1 and
   fails. Expected: the read returns A's data, and re-encryption of A happens
   after it.
3. **Build over a running write-back.** Write A, then force P's counter line
   out dirty so that its eviction write-back is in flight, and start a region
   build. Without the drain the build invalidates the write-back buffer with a
   write outstanding, and the old line can land over the new tree. Expected: the
   build waits for the B, and A then reads as zeros.
4. **Build leaves old trusted lines.** Write A so that P's counter line is
   cached and dirty, then rebuild the region without reset and read A. A kept
   line still claims A's old minor. Expected: A reads as zeros, and the next
   write to A takes minor 1 under major 0.
5. **Dirty line dropped after a failed eviction walk.** Write C, then touch page
   P so that C's counter line is evicted dirty while the node is not cached, and
   answer the eviction walk's node fetch with an old image. Dropping the line
   lets a later fetch verify the old counter line, so C's minor rolls back and
   an IV repeats. Expected: one retry, then C reads back its data. With a second
   bad answer integrity mode locks down.
6. **Eviction walk waiting on its slot.** Found while building the model. Evict
   a dirty counter line, and on the clock its write-back B frees the slot, evict
   the node into the same slot. A walk that waits for its slot to be free never
   finishes, and later misses on the page hang. Expected: the eviction walk
   finishes on the B of its victim write, and the node's eviction follows.
7. **Forwarding from the write stage only.** Install a counter line, increment a
   minor in its second column on two consecutive clocks, and on the next clock
   increment a minor in the first column. That increment looked up while the
   install was writing, and only the write two clocks back holds its column.
   Expected: each minor reads back incremented once.
8. **Dirty bit set at write.** Install a counter line, increment a minor, and
   within two clocks install another line into the same way. With the dirty bit
   set at write, the victim looks clean and is dropped with its increment.
   Expected: the victim goes to the write-back buffer and keeps the increment.
9. **Fill without forwarding into its victim.** Install a counter line,
   increment a minor, and on the next clock but one install another line over
   it. The victim copy is read before the increment is written. Expected: the
   write-back carries the increment, as seen when the line is read back after
   it lands.

Counterexamples 10 to 15 come from the eviction model. In them pages P0, P1
and P2 have counter lines C0, C1 and C2, and N0 is the node whose version is
kept in the on-chip top.

10. **One spare walk slot.** Found in the draft rules for concurrent eviction
    walks. P0, P1 and P2 share a level-1 node N1 under N0. C2 waits dirty in
    the write-back buffer, N1 is off chip, and N0 is cached and dirty. A miss on P0 anchors its demand walk on N0 and fetches C0 and N1.
    Before N1 is checked, an install from another subtree evicts N0 into the
    write-back buffer. C2's eviction walk starts in the spare slot, finds N1
    unchecked in P0's walk and waits for that check. A miss on P1 merges on N1
    and takes the last slot that demand walks may use. The check of N1 waits
    for N0's write-back, and N0's eviction walk finds no free slot, so nothing
    moves. With 8 slots the same needs seven demand walks held up under N0.
    Expected: N0's walk starts, N0 is written, N1 is checked against the
    fetched N0, and all three pages finish.
11. **Join after the hash.** C0 and C1 share N0, which is off chip, and both
    are evicted dirty. C1's walk fetches N0, checks it, bumps C1 in it, sends
    C1 and starts N0's tag. C0's walk then joins and bumps C0 in that copy, but
    N0 lands with the content its tag was computed over, without C0's bump,
    while C0 is written under the new version. Expected: C0's walk waits for
    N0's B, fetches the new N0 and writes it again, and both pages read back.
12. **Bump into a hashed write-back entry.** C0 sits under N1. N1 is dirty in
    the write-back buffer, and its own walk has bumped N1 in N0 and taken the
    entry for its tag, but the write is held (for example by AW
    backpressure). C0 is evicted dirty, and its walk finds N1's entry unsent
    and bumps C0 there. N1 lands without the bump. Expected: C0's walk waits
    for N1's B, then fetches N1 and bumps it in its own buffer.
13. **Second copy of an ancestor.** C0 under N1 and C1 under N2 are evicted
    dirty while N1, N2 and N0 are off chip. C0's walk fetches N1 and then N0.
    C1's walk fetches N2 and, not seeing C0's buffer, fetches N0 as well. Two
    copies of N0 are then bumped and written under the same parent version.
    Expected: C1's walk joins C0's copy of N0 before its hash, or waits for its
    B.
14. **Demand fetch of a line in an eviction buffer.** C0 is evicted dirty,
    and its walk fetches N1 and bumps C0 in it, so C0 is written under the new
    version. A read of P0 then misses and its demand walk fetches N1 from
    DRAM, which still has C0's old version. C0's check then fails without an
    attack, or an old C0 replayed with its old tag passes. Expected: the demand
    walk waits for N1's B and fetches N1 afterwards.
15. **Demand walks in every walk slot.** Three walks of other subtrees hold
    all the slots and wait for the one way of the set, whose dirty N2 needs a
    write-back entry. The write-back buffer is full of N1, C1 and C0, whose
    eviction walks cannot start without a slot. Expected: demand walks are
    refused the slots kept for eviction walks, the victims are written and the
    installs go on.

Counterexamples 16 to 21 come from the wait-list model. In them lines A and
B are data lines on pages whose counter lines (bank C) or MAC lines (bank M)
fall in one set, and the set is full, so an install into it evicts the line
that was installed first. Each step names what the cache's ports see.

16. **MSHR freed under a lookup.** Read A with its counter line cold, and
    answer the walk's counter-line fetch with controller poison, so the read
    fails. Read A again so that its lookup is one clock behind the failed
    MSHR's last pass. The lookup compares the MSHR in C, the pass frees it in
    D, and in the next clock the read is appended to an MSHR that no longer
    exists and never answers. The same holds for an install whose list has
    just drained. Expected: the second read fails with SLVERR and poison, or
    fetches the line again and returns its data, and its ID is not hung.
17. **Victim moved under a lookup in C.** Read A and then B with both counter
    lines cold, so that B's install evicts A's counter line from the set,
    and read A again so that its lookup is one clock behind B's install. The
    lookup found A in the way in C, and in D the way holds B's counter line,
    so the read would take B's minor. Expected: the read misses, fetches A's
    counter line again and returns A's data with no tag failure.
18. **MAC write waiting on an MSHR list.** Read A with its MAC line cold, then
    write A's neighbour A' in the same MAC line with a full write before the
    fill returns. If the MAC write waits on the MSHR's list, its posted write
    frees its tracker entry, and the entry's next request finds its old list
    link still set, so two lists share it. Expected: the write's tag merges
    into the MSHR copy, the B comes back OKAY, and reads of A and A' both
    return their data, also when the fill carries controller poison (then
    only the read of A fails).
19. **Retry list woken by walks only.** With every counter line cached, read
    A so that its MAC line misses and takes the last free MSHR, then read B
    of another MAC line, which goes on the retry list. Let A's fill return.
    No walk runs, so a retry list that wakes only on a walk slot release
    never sends B again. Expected: B is looked up again when A's MSHR is
    freed and returns its data.
20. **One re-lookup per release.** As in 19, with reads of B and B' (two
    lines of one MAC line) both on the retry list. When A's MSHR is freed,
    write B'' of that MAC line with a full write so that its MAC write
    reaches D just before the re-lookup of B, which then hits the
    write-validated line and takes no MSHR. With one re-lookup per release,
    B' waits for a release that never comes. Expected: B' is looked up
    again while an MSHR is free and returns its data.
21. **Stuck write-back entry keeps its list.** Write A so that its counter
    line is dirty, evict it by reading other pages of the set, and answer
    both fetches of the eviction walk's parent with a flipped image. Read A
    while the entry waits for its walk. Expected: integrity mode locks down,
    the read gets SLVERR and poison, and a later read of A fails at once.


Counterexamples 22 to 27 also come from the wait-list model, with the
registered append, the posted-write table, held failed fills and prefetch.
In bank C the attack is a replayed counter line that fails every fetch until
the line is written again.

22. **Install under an append in flight.** Read A with its counter line
    cold, and replay the counter line so that the walk fails. Read A again
    so that its lookup reaches D one clock before the failed MSHR's last
    pass. The append is still on its way to the list table, so the pass
    finds the list empty and frees the MSHR, and the append lands on a freed
    MSHR. The same happens to an install whose list has drained, for example
    of a prefetched line. Expected: the second read fails with SLVERR and
    poison (for the install, it returns A's data), and the MSHR is freed one
    pass later.
23. **Failed fill freed before the retry list.** With every walk slot busy,
    read A so that it waits on the retry list. Read A' of the same page so
    that it starts the walk when a slot frees, and replay the page's counter
    line. If the failed MSHR is freed once its own list is answered, the
    read of A from the retry list misses, fetches the counter line again,
    fails again and logs a second entry. Expected: both reads fail with
    SLVERR and poison, and the log has one entry.
24. **Held fill waiting for a release.** Read A with its counter line cold
    so that it takes the last MSHR, then write B on another page, which goes
    on the retry list. Replay A's counter line. The failed MSHR is held until
    the retry list has passed B, and B waits for a free MSHR, so both hang.
    Expected: B is looked up again at once, goes back on the retry list or
    takes the MSHR once it is freed, and gets its B. The read of A fails.
25. **Poisoned MAC MSHR dropped with a merged write.** Read A with its MAC
    line cold, and before the fill returns write A' of the same MAC line
    with a full write, which merges into the MSHR and gets OKAY. Return the
    fill with controller poison while a read of another MAC line waits on
    the retry list. If the held MSHR is freed without installing, A''s tag
    is lost. Expected: the read of A fails with SLVERR and poison, and A'
    reads back its data.
26. **Lookup that misses a posted write.** Write A so that its counter line
    is dirty, evict the line by reading other pages of its set, and hold the
    write-back's B (for example with slow B responses) after the write is
    sent. Read A. A lookup that does not compare the posted-write table
    fetches the old counter line, whose check fails, or which a replay of
    the old image would pass. Expected: the read waits for the B, fetches
    the new line and returns A's data with no log entry.
27. **Prefetch across a build.** Start a stream of writes so that bank C
    prefetches the counter line of the page ahead, and stop it before that
    page. Switch the last integrity key ID to bypass, commit a new internal
    key and start a region build while the prefetch is in flight. If the
    fill is checked after the commit, it fails under the new key and logs,
    or passes a line from before the build. Expected: the commit waits for
    the fill, no entry is logged, and reads of the page after the build
    return zeros.
