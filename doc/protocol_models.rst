Protocol models
===============

The metadata chain protocol between the counter cache, the tree levels, the
root and the parallel verifier is checked with two Murphi models. The chain
model, ``model/ime_chain.m``, follows whole chains across two tree levels and
the root, one message or event at a time. The level pipeline model,
``model/ime_level_pipe.m``, follows one ``ime_tree_lvl`` cycle by cycle with
its tables. Both run in Rumur (the Debian ``rumur`` package) under
``make model``.

The rules below are the ones the models needed in order to pass. Some were
open in the architecture and are decided here, and some are stalls and
bypasses that the architecture does not mention. ``ime_tree_lvl`` and
``ime_pverify`` must follow all of them. Seven rules of the chain model and
the ten stalls, bypasses and row rules of the pipeline model have a constant
in their model, and clearing the constant gives the counterexample listed
further down.

Chain model
-----------

Contents
~~~~~~~~

The model holds the formal-size tree, cut down to the nodes on which chains
collide.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Part
     - Contents
   * - Counter level
     - Counter blocks 0 and 1, each on chip or not, one outstanding miss
       (MSHR) per block, the hash of a fetched block as its own step
   * - Level 1
     - Node A over block 0 and node B over block 1, a cache of one line, a
       speculative buffer of two entries, one hash job per node
   * - Level 2
     - Node X over A and B, a cache of one line, a speculative buffer of two
       entries, one hash job
   * - Root
     - Root register and a root buffer of two entries
   * - Verifier
     - Check, expect, due and end records of each chain, in-order release,
       early counter fill, lock on a mismatch
   * - Chains
     - Three, each a write hit (UPD) or a read or write miss (VERI) on either
       block, started in sequence order

A hash is modelled as the content it covers. A counter block is its counter
value, A and B hold the value of their block, X holds the values of A and B,
and the root holds X. Equal content then gives an equal hash and different
content a different one, which is all the protocol relies on. A run starts
with every counter at 1 and a consistent tree, from any of 24 combinations of
what is on chip (each counter block, A or B or nothing at level 1, X or
nothing at level 2).

Memory answers a fetch with the stored node or counter block. Once per run it
may instead return the previous version (one entry one step back), which is
the replay an attacker can mount. One cache eviction may happen at any point
of a run, on any level, so that pins are exercised in the middle of a chain.
A power-fail warning may come at any point, after which no chain starts.

Each level takes the head message of its input queue only, looks for the node
in the buffer (newest entry first) and then in the cache, and otherwise
fetches it. A message that needs a new buffer entry waits while the buffer is
full. Fetch responses, hash results, emissions, releases and evictions are
separate steps, so the model explores every order in which they can happen.
Memory answers fetches in any order.

Properties
~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Property
     - Check
   * - Ownership
     - A buffer entry pops only when every chain merged into it has passed,
       its check is done and its content does not come from a stale fetch. A
       counter fill happens only after the chain's own pairs matched. A
       trusted update never carries unverified data
   * - Stale fetch
     - A chain that holds a stale check never passes or fills, and a mismatch
       locks the region at once. A lock without a stale fetch is a false fault
       and fails the model
   * - Order
     - Buffers and the root buffer pop from the head only, on the release of
       an older or equal sequence number, and a release never replaces a newer
       cached version
   * - Data
     - Whenever every chain has passed, the root equals the fold of the
       current counters. After a drain the buffers are empty and the newest
       copy of each node (cache line or memory) equals the fold
   * - Deadlock
     - A state with no step left that is neither drained nor locked fails
       (Rumur's stuck detection)
   * - Drain
     - From every reachable state, a drained or locked state can still be
       reached (a liveness property)
   * - Early fill
     - A VERI chain that ended at a trusted cache hit and whose pairs all
       matched never waits for an older chain

Cover points confirm that the run reaches the cases of interest: an update
merged into a node still being fetched, a merged chain that fetched the node
going on as VERI, an entry of an older chain popped behind a newer one, a
released node written to memory because its way was pinned, a counter filled
before an older chain passed, a full buffer with a chain waiting, two
speculative roots buffered, a stale counter block, level-1 node and level-2
node returned, and a stale fetch detected.

Rules
~~~~~

The chain model takes the following rules. Rules 3, 9 and 14 restate the
architecture and the chain protocol decisions, and the others settle points
that they leave open.

#. The verifier must know which check and expect pairs a chain owes. A level
   that takes a message with child fetched announces the pair for the level
   below with a due record in the same step, before the chain can end
   anywhere above it, and ``ime_root`` does the same for level H. A chain
   passes when its end record is in and every announced pair holds a check
   and an expect that are equal. A record of a pair that was never announced
   is an error.
#. A mismatching pair locks at once, whichever chain it belongs to. Nothing
   is released after the lock.
#. Each level takes, allocates, fetches and emits in sequence order, and a
   chain passes only with its end record (the architecture's rules, kept).
#. A speculative update merges into the newest buffer entry of its node when
   no update hash has been submitted for that entry. That includes an entry
   filled by a VERI fetch and an entry whose fetch has not returned. The entry
   takes the newer sequence number and becomes an update (dirty) fill. When a
   hash has been submitted, the update copies the version into a new entry
   while the buffer has a free one, and folds into the version while the
   buffer is full. A fold is written like a merge once the job's row reads
   are done and leaves the version open, so a second job follows.
#. While a fetch is pending, merged entry values are held beside the entry
   and laid over the data when memory returns. The check hashes the data as
   fetched, never the merged version.
#. A fetched node that carries updates needs two hash jobs on its node, the
   check first and then the new version. The one-job rule covers both.
#. The expected entry for a fetched child comes from the node version before
   this chain's update. When that node is itself being fetched, it is the
   value an older chain merged into the slot if there is one, and otherwise
   the fetched value of the slot when memory returns.
#. A level requests a hash job as soon as the node has none out. The job
   takes the newest version as it is in the grant cycle, for the newest chain
   waiting on the node, and that version is closed to merging from then on.
   At the grant every older chain waiting on the node is resolved. One that
   fetched the node at this level goes on upward as VERI with child fetched
   set, and the others end here with an untrusted end record. (The chain
   model grants at once, the pipeline model at any later cycle.)
#. Every release pops each head entry whose sequence number is older than or
   equal to the released one (the chain protocol decision, kept).
#. An end record is trusted only for a VERI chain that ends at a cache hit,
   or at the root while the root buffer is empty. Only a chain that started
   as VERI at the counter level can get an early fill, because only it owns a
   counter MSHR.
#. A cache line is pinned while a chain that updated its node has been taken
   in by the level and not yet emitted upward.
#. A released entry replaces the cache line when the line holds the same
   node, is free or is not pinned (a dirty victim is written back). If the
   line is pinned, a released update is written to memory and a released VERI
   fill is dropped.
#. An update that reaches the root without the speculative flag writes the
   root register, and the root buffer is then empty. A speculative one takes
   a root buffer entry and waits while the root buffer is full.
#. A metadata write reaches memory before a later read of the same address is
   answered. The memory master's same-address rule provides this.

One finding goes against the wording of the architecture. A node does not have
to stay pinned until its newest hash is applied at the parent. Because every
level takes and emits chains in order, a chain that refetches an evicted node
reaches the parent behind the chain that carries the node's new hash, so its
expected entry is already the new one. With ``PIN_SCOPE = 1`` the model pins a
line only while a chain on it waits for its hash job, and it still passes
(``make model-variants``, 1,883,888 states). That shorter pin is needed,
because the waiting job hashes the line. The RTL may keep the longer pin of
rule 11, which is simpler.

Level pipeline model
--------------------

Pipeline
~~~~~~~~

The model is one tree level with two nodes (node 0 over children 0 and 1,
node 1 over child 2), a cache of one line, a speculative buffer of two
entries kept as a ring, a node store of four rows, one copy register, one
write-back register, an input queue of two messages and one hash port. Chains
arrive from the level below as a VERI of any child, as a trusted UPD,
speculative UPD or speculative UPD with child fetched of child 0 or 1, and as
a speculative UPD of child 2. Up to three chains are modelled. Each step of
the model is one clock cycle.

The buffer is a table of node index, sequence number, state and row, as in
the design, and every node version lives in a row of the node store. The
cache line is a row too, so a release hands its row to the line by pointer.
A node in the model has two entries, so it moves as two beats and a hash job
reads it over two cycles, where the small build takes four.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Row operation
     - Timing in the model
   * - Entry write
     - An update writes its entry into the row of the node's newest version
       in its apply cycle
   * - Copy
     - A new version is decided in the apply cycle, the source row is read in
       the next cycle and the new row is written in the one after, with the
       new entry in place. One copy is in flight at a time
   * - Fill
     - A fetch takes a free row and reserves the node's check job at intake.
       Each beat arrives in a cycle of its own, is written into the row unless
       an update has already written that entry (the row's mask), and goes
       into the check job as it arrives
   * - Job read
     - An update job reads one entry of its row a cycle from its grant. The
       job counts as submitted at the grant, which closes the version and
       fixes the chain it hashes for
   * - Write-back
     - A dirty victim or a released node whose way is pinned goes to memory
       from its row, one W beat a cycle as the bus takes them. The row keeps
       a write-pending state until the last beat and is given to no fetch or
       copy before that

The pipeline has two stages. The lookup stage reads the child's entry from
the row of the node's newest version (the store has a cycle of read latency).
The apply stage makes the intake decision of the chain model with the tag,
buffer and job tables as they are in its own cycle (flops) and with the entry
that the lookup read. Everything else that happens in a cycle decides on the
state at the start of the cycle and writes at its end.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Step
     - Reads
     - Writes
   * - Lookup
     - Child's entry in the newest version's row
     - Store data into the apply stage
   * - Apply
     - Buffer table, cache tag, job table, copy register, store data
     - Row entry, buffer entry, copy, chain queue, fetch request, records
   * - Fetch beat
     - Memory data, row mask
     - Row entry, check job, pending expects
   * - Copy
     - Source row
     - Copy register, then the new row
   * - Hash grant and job reads
     - Newest version's row
     - Job, version closed, older waiting chains resolved
   * - Hash result
     - Job table
     - Chain ready or check record, job slot freed
   * - Pop
     - Head entry, cache tag, pins
     - Buffer, cache line and its row, write-back register
   * - Write-back beat
     - Row
     - Memory, row freed after the last beat
   * - Emission
     - Oldest chain in the level
     - Message to the parent

In one cycle the environment may deliver a new message, one fetch beat or one
hash result, a hash grant for either node, the next release and a W beat of
the write-back. A release is offered only once the chain has left the level
with its check and expect records, and the head entry pops in the first cycle
after its chain's release in which the write-back register is free (a pop
that writes nothing back never waits). The oldest chain is emitted as soon as
it is ready. Memory answers no read of a node while that node's write-back is
in flight, which is the memory master's same-address rule. The model starts
with the line holding node 0, node 1 or nothing.

The model checks the following.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Property
     - Check
   * - Ownership
     - Releases pop only entries whose chains all passed and whose check and
       hash are done. No row is freed while a copy or a job reads it, no copy
       reads a row that is still filling, and a fetch or copy always finds a
       free row
   * - Data
     - Every expected entry equals the child's version before the chain, every
       fetched node (its beats and its check) equals the version the parent
       holds, and every emitted hash equals the node after all updates up to
       its chain. Whenever every chain that has arrived has left the level,
       the parent's entry of each node (the last hash emitted for it) equals
       the node after every update so far. After the drain the buffer is
       empty, no write-back is in flight, and the line's row or memory holds
       the current node
   * - Order
     - Emission is in sequence order, and buffer pops go from the head only
   * - Deadlock
     - Every cycle that the model takes changes its state, so a state with
       nothing left to do before the drain is complete is reported as a
       deadlock

Stalls and bypasses
~~~~~~~~~~~~~~~~~~~

The plan names these stalls and bypasses: one hash job per node (a later
update merges or takes a new entry), a fetch in flight (the entry is
allocated at intake and filled as its beats arrive), intake order, and the
row rules of one node. With only the first three the pipeline loses updates
and deadlocks. The model has eleven rules, each a constant in
``model/ime_level_pipe.m``. The first five are the ones the model needed
beyond the row rules of the architecture, the next five are those row rules,
and the last is the fold into a full buffer.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Constant
     - Rule
   * - ``STORE_REREAD``
     - The apply stage uses store data only if the entry it read was not
       written, and its node's version did not move to another row, in the
       cycle of the read or later. Otherwise it reads again, which costs a
       cycle
   * - ``PIN_APPLY``
     - The line of the node in the apply stage is pinned, so a pop in that
       cycle writes its node to memory instead of evicting it
   * - ``SUBMIT_YIELDS``
     - The hash port is not granted to the node that the apply stage works on
       in the same cycle
   * - ``FILL_SEES_MERGE``
     - A fetch beat takes the row mask as the apply stage leaves it in the
       same cycle, and serves an expect that the apply stage leaves pending in
       that cycle
   * - ``POP_SEES_MERGE``
     - A pop compares the sequence number of the head entry as the apply
       stage leaves it in the same cycle, so an entry that takes a newer chain
       in that cycle does not pop
   * - ``COPY_FOLDS``
     - An update for a node whose copy is in flight is folded into the copy
       register, and the copy writes it with the rest of the row. Any other
       message for that node waits until the copy lands
   * - ``FILL_MASK``
     - A fill beat writes only the entries outside the row's mask of entries
       written by updates
   * - ``CHECK_ON_BEATS``
     - The check job takes the beats as they arrive, not the row after the
       fill
   * - ``WRITE_PENDING``
     - A row keeps its write-pending state until the last W beat of its
       write-back is taken, and is not given to a fetch or a copy before that
   * - ``JOB_FIRST_READ``
     - An update job counts as submitted at its first row read. A trusted
       update of the line that the job is reading waits until the reads are
       done and then becomes the waiting chain of a second job, and a
       speculative update after the first read makes a new version by a copy
   * - ``FOLD_WHEN_FULL``
     - A speculative update of a version whose job has been submitted folds
       into that version when the buffer is full, once the job's row reads
       are done. The version takes the update's sequence number and stays
       open, so the job that follows covers the fold. Without the rule such an
       update waits for a free entry, which loses nothing but lets chains
       queue behind a full buffer on a shared path

A level that lets only one operation change its tables and rows in a cycle
meets ``PIN_APPLY``, ``SUBMIT_YIELDS``, ``FILL_SEES_MERGE``,
``POP_SEES_MERGE`` and ``COPY_FOLDS`` by construction, as long as the
operations it defers are never lost, but it still needs ``STORE_REREAD`` for
any RAM it reads. Two findings of the model settle points the architecture
leaves open. A copy never has a filling row as its source, because an update
merges into a filling row under its mask and the node's check job holds the
one job slot until the check returns, so the version cannot be closed before
its fill. And one spare row beside the line and the buffer entries is enough
for one write-back register, because the model never finds a fetch or copy
without a free row.

Comparison with the design
~~~~~~~~~~~~~~~~~~~~~~~~~~

We read ``rtl/ime_tree_lvl*.sv`` against the row rules. The level runs one
central operation at a time (pop, check, submit, flush step or intake), and
an operation that reads the node store finishes two cycles later, before the
next one starts. From that reading, every rule of the model holds in the
design, most of them by serialization, but no run of the model or of a proof
checks the RTL against them. The design differs from the architecture in the
following ways, none of which loses data in the model's terms.

.. list-table::
   :header-rows: 1
   :widths: 26 37 37

   * - Stimulus
     - Architecture
     - Design
   * - Speculative update of a node whose copy is in flight (row R1)
     - The update waits for that node or is folded into the copy, and other
       nodes go on
     - Every intake waits until the copy has written its row, whatever its
       node
   * - Update of a node still being fetched, then the node arrives (row R2)
     - The check hash is taken over the beats as they arrive
     - The fill writes the entries under the mask into a shadow row, and a
       separate check operation reads the node as it arrived from the two
       rows after the fill. Each buffer entry has a shadow row
   * - VERI or update with child fetched on a node still being fetched
     - The expected entry comes from the row under the mask or from the
       arriving beat
     - The message waits until the fetched node has been read for its check
   * - Release of a dirty node to memory with the W channel held (row R3)
     - The row keeps a write-pending mark and spare rows cover it
     - The node is copied into a node-wide write-back register at the
       release, and the row is free at once
   * - Update in the cycles of a hash job's row reads (row R7)
     - A small-build job reads its row over four cycles, counts as submitted
       at the first read, and a later update opens a new version or marks the
       node changed
     - The job reads the whole node in one store read into a node-wide job
       register in every build, so no update meets a partial read. The
       architecture calls a node-wide register in the small build a defect

Counterexamples and tests
-------------------------

``make model-variants`` clears each rule in turn and requires the model to
fail with the stated error. The traces are the shortest that Rumur finds
(breadth first, on one thread so that every run prints the same trace), with
the stale fetch switched off where the failure does not need it. Every test
below ends with the check that the root equals the tree folded
over the testbench model's counters, and every test on the level runs with a
monitor that the messages to the parent carry rising sequence numbers.

Chain model
~~~~~~~~~~~

**In-order emission** (``IN_ORDER_EMIT``, fails with ``no false fault``).
Counter block 1 on chip, level 1 holds A, level 2 empty. Chains 0 and 1 write
block 1. At level 1, chain 0 misses B and fetches it, and chain 1 merges into
B's entry. When B's check and update hashes are done, chain 0 goes on as VERI
and chain 1 as UPD. If level 1 emits chain 1 first, level 2 applies chain 1's
hash of B to X, and chain 0's expected entry for B is then the new hash while
its check is the hash of B as fetched. The region locks with no attack.
Test ``emit_order_two_writes``: two writes to one counter block whose level-1
and level-2 nodes are uncached. Expected: no fault, seq 0 reaches level 2
before seq 1, the root is current. At the top level this is also design review
row 1 (``top_upd_then_veri_same_node``).

**End records** (``END_RECORDS``, fails with ``root register current once
every chain passed``). Counter block 1 on chip, level 1 holds A, level 2
empty. Chain 0 writes block 1. Without end records the verifier has nothing
to wait for, because no pair has been announced yet, and the chain passes at
once, before its update has reached level 1. Its release has gone by before
the entries it creates at levels 1 and 2 and at the root exist. Test
``end_record_write_hit``: one write whose level-1 node is cached and one whose
level-1 node is not, with the level-2 fetch delayed. Expected: no release of
either chain before the end record from ``ime_root``, the root current after
the release.

**Due records** (``DUE_RECORDS``, fails with ``unverified counter block
filled``). Counter block 0 off chip, level 1 holds A, level 2 empty. Chain 0
is a read miss on block 0 and memory returns the previous version of the
counter block. Level 1 hits A in its cache and at once sends the expected
entry for block 0 and a trusted end record, while the block's own hash is
still in the AES pipeline. Under the rule "end record in and every check
present equal to its expect" the chain passes with no check, and the stale
block is filled. Test ``due_counter_replay``: a read miss on a counter block
whose level-1 node is cached, memory replaying the previous counter block,
the block's hash held back. Expected: no fill, ``FaultCounter``, SLVERR with
poison, the region locked.

**Pop on older or equal** (``POP_OLDER_OR_EQUAL``, fails with ``drain ends
with every buffer empty``). Counter block 1 on chip, block 0 off chip, level 1
empty, level 2 holds X. Chain 0 writes block 1, chain 1 reads block 0 (a
miss), chain 2 writes block 1. At level 1, chain 0 misses B and fetches it
(entry B(0)), chain 1 misses A and fetches it (entry A(1)), and chain 2 merges
into B's entry, whose update hash waits for B's check, so the entry becomes
B(2). The buffer now holds B(2) ahead of A(1). Release 0 pops nothing, release
1 finds B(2) at the head, and release 2 pops B(2). If a release pops only an
equal sequence number, A(1) stays in the buffer for good. With the rule,
release 2 pops B(2) and then A(1). Design review row S3 (chains 5, 6 and 7
writing under uncached A, B and A) is the same pattern. Tests ``pop_bab`` and
``case3_aba``: the two sequences with both level-1 nodes uncached, then a
drain. Expected: both buffers empty after the drain, the released versions in
the cache or in memory, the root current.

**Merged chain that fetched the node** (``MERGED_FETCHER_VERI``, fails with
``record of a pair that was never announced``). Counter block 1 on chip,
level 1 holds A, level 2 empty. Chains 0 and 1 write block 1. Chain 0 misses B
and fetches it, chain 1 merges into B's entry, memory returns B and its check
hash comes back. If chain 0 now ends at level 1, no level announces or sends
B's expected entry, so B's check is never compared and chain 0 passes with B
unchecked, and chain 1's update is built on it. With the rule, chain 0 goes on
to level 2 as VERI with child fetched, and level 2 announces pair 1 and sends
B's entry from X. Tests ``case2_merged_fetcher`` and ``case2_tampered``
(design review row S2): chain 5 misses level-1 W and level-2 X, chain 6 merges
into X's entry while X is being fetched, once with X returned correctly and
once with the previous version of X. Expected: no fault and a current root in
the first, ``FaultNode`` at level 2 and nothing released in the second.

**Early counter fill** (``EARLY_FILL``, fails with ``counter fill never waits
for an older chain``). Both counter blocks off chip, level 1 holds A, level 2
empty. Chain 0 is a read miss on block 1 and chain 1 a read miss on block 0.
Chain 0 misses B and waits for its fetch. Chain 1 hits A in the cache, its
end record is trusted and its pair matches, but without the rule its counter
waits for chain 0 to pass. The model can only show the wait. Its cost is that
such a miss waits for every older chain, up to the roughly 1,100 cycles of a
full chain in the large build (design review row S6). Test
``early_two_reads``: the two reads with chain 0's fetch delayed. Expected: the
early release and the counter fill of chain 1 before the release of chain 0,
buffer pops still in order.

**Pinned lines** (``PIN_SCOPE = 0``, fails with ``trusted update without its
line``). Counter block 1 on chip, level 1 holds B. Chains 0 and 1 write block
1. Chain 0 updates B in the cache and its hash job goes out. Chain 1 updates B
in the cache while the job is out, so its version exists only in the line.
Without a pin the line is evicted, and when chain 0's job returns the level
has no copy of the version that chain 1 must hash. Test ``pinned_line``: two
writes to one block with the level-1 node cached and a fill into the same set
while the first hash is out. Expected: the line is not the victim, the filled
node goes to another way or to memory, the root is current.

Level pipeline model
~~~~~~~~~~~~~~~~~~~~

These cases depend on two events meeting in one cycle or a few cycles apart.
Each test sweeps the delay of the second event over a few cycles so that one
run of the sweep hits the cycle, and a cover point in the testbench confirms
it. The level is named in the model's terms (node 0 over children 0 and 1,
node 1 over child 2).

**Store re-read** (``STORE_REREAD``, fails with ``expected entry is not the
child's version before this chain``). The line holds node 0. Chain 0 is a
trusted update of child 0 and chain 1 a VERI of child 0 right behind it. Chain
1's lookup reads the row in the cycle in which chain 0's apply stage writes
it, so chain 1 takes its expected entry from the old row. Test
``pipe_store_reread``: a trusted write to a cached node followed on the next
cycle by a message with child fetched under the same node. Expected: the
expected entry is the new one, no fault.

**Pin of the apply stage** (``PIN_APPLY``, fails with ``row freed while a
store operation reads it``). The line holds node 0. Chain 0's VERI of child 2
fetches node 1, and chain 1, a speculative update of child 0, is applied in
the cycle after chain 0's release. The apply stage starts a copy of the line's
row into a new version, and in the same cycle the pop of node 1 evicts node 0
and frees its row, which the copy reads in the next cycle. Test
``pipe_pin_apply`` drives the earlier form of this case, a trusted write to
the cached node of a one-way set in the cycle of a release of another node of
that set. The form with a speculative write, whose copy reads the evicted
row, has no test yet. Expected: the released node goes to memory, the copy
reads the old line, both chains finish.

**Grant yields to the apply stage** (``SUBMIT_YIELDS``, fails with ``emitted
hash is not the node as its chain left it``). The line holds node 0. Chains 0
and 1 are trusted updates of children 0 and 1. The hash port is granted to
node 0 for chain 0 in the cycle in which chain 1 writes the line, so the job
reads entry 1 after chain 1's write, and chain 0 is emitted with a hash that
already covers the update of the chain behind it. Test ``pipe_grant_yields``
drives two speculative writes to one uncached node with the hash port free,
the earlier form of this case. The form with two trusted writes to a cached
node has no test yet. Expected: the hash emitted for each chain covers exactly
the updates up to it. This is design review row 3 at the level's own hash port
(``top_merge_one_block_aes_loaded``).

**Fill sees the merge** (``FILL_SEES_MERGE``, fails with ``expected entry is
not the child's version before this chain``). Chain 0's VERI of child 2
fetches node 1. Chain 1's speculative update of child 2 is laid into the
filling row in the cycle in which the beat of that entry arrives, and the
beat takes the mask as it was at the start of the cycle, so it overwrites the
update. Chain 2's VERI of child 2 then gets the fetched entry as its expected
value. Test ``pipe_fill_merge``: two speculative writes to an uncached node
with the beat of the written entry timed against the second. Expected: the
emitted hash covers both updates.

**Pop sees the merge** (``POP_SEES_MERGE``, fails with ``entry released
before every chain in it passed``). Chain 0's VERI fetched node 1. A
speculative update of node 1 merges into that entry in the cycle in which the
entry pops after chain 0's release, so the merged update reaches the cache
before its chain passed. Test ``pipe_pop_merge``: a read miss on an uncached
node, then a speculative write to it, with the release of the read timed
against the write. Expected: the entry stays in the buffer until the write's
chain passes, and the cache never holds the new version before that.

**Copy in flight** (``COPY_FOLDS``, fails with ``expected entry is not the
child's version before this chain``, design review row R1). The line holds
node 0. Chain 0, a speculative update of child 0, makes a new version by a
copy of the line's row. Chain 1, an update of child 0 on the next cycle,
finds the new version and writes its entry into the new row before the copy
lands, and the copy overwrites it. Chain 2's VERI of child 0 then gets chain
0's value as its expected entry. Test ``rows_consecutive_updates``: updates
of one cached node on consecutive cycles, the first speculative, then a read
miss under the same node. Expected: the second update is in the new version,
the root is current.

**Fill mask** (``FILL_MASK``, fails with ``expected entry is not the child's
version before this chain``, row R2). Chain 0's VERI of child 2 fetches node
1, and chain 1's speculative update of child 2 is laid into the row before
the first beat arrives. The beat writes the whole entry back to the fetched
value. Test ``rows_update_while_filling``: an update landing between a node's
fetch and each of its beats. Expected: the update survives the fill, the
check passes.

**Check over the beats** (``CHECK_ON_BEATS``, fails with ``fetched node is
not the version its parent holds``, row R2). The same stimulus, with the
check job taken from the row after the last beat. The row holds chain 1's
update, so the check differs from the parent's entry and the region would
lock with no tampering. Test ``rows_update_while_filling``, as above, with a
check that no fault is raised.

**Write pending** (``WRITE_PENDING``, fails with ``memory holds a stale
node``, row R3). The line holds node 0. Chain 0's VERI of child 2 fetches node
1, chain 1 updates node 0 in the line, and chain 2, another trusted update of
child 0, arrives after chain 1's hash has returned. Chain 0's release evicts
the dirty node 0 to install node 1, and its row is freed before its W beats
are taken. Chain 2 misses node 0, its fetch takes that row and lays its
update into it, and the write-back then sends chain 2's update to memory.
The fetch returns a node that differs from the parent's entry. Test
``release_writeback_same_node``: a dirty node evicted by releases into its set
and read again right behind its own write-back, swept over the delay between
the two, with the memory slow to take requests, and
``rows_writeback_backpressure`` for the same with later fetches and releases
going on. Expected: the refetch returns the node that was written back, no
fault, the root is current. The design copies the node into its write-back
register at the release instead of keeping a write-pending mark (design
review row R3), so these tests check that register rather than the mark.

**Job counted at its first read** (``JOB_FIRST_READ``, fails with ``emitted
hash is not the node as its chain left it``, row R7). The line holds node 0.
Chains 0 and 1 are trusted updates of child 0. The job for chain 0 reads entry
0, chain 1 then writes entry 0 of the line, and the job, counted as submitted
only at its last read, takes chain 1 as its owner. Chain 1 is emitted with a
hash that lacks its own update, and no second job follows. The design reads a
node in one store read, so no update can land between a job's reads, and the
small build's four-cycle job read is not built. A test that lands an update in
each cycle of a job's row reads, then evicts, refetches, drains and recovers,
is not written. Expected: a second job follows, no fault, the root is current.

Running the models
------------------

``make model`` generates each verifier with ``rumur --deadlock-detection
stuck``, compiles it with ``cc -O2 -mcx16 -lpthread`` and runs it into
``$(MODEL_BUILD)`` (``build/model`` unless set). It fails when a model reports
an error, a deadlock, a failed liveness property or a cover point never hit,
or when a verifier cannot be built or run. ``make model-variants`` runs the
variants above on one thread each and fails when one of them does not end as
stated. It took 16 minutes, most of it in the C compiler, in its last full
run, which was before the pipeline model took the buffer rows. Since then only
the ten ``ime_level_pipe`` variants have been run (``make model-variants`` with
``MODEL_VARIANTS`` set to them), in 380 s, of which 250 s were generation and
compilation. Every one failed as stated. Neither target is part of CI.

.. list-table:: Results of ``make model``
   :header-rows: 1
   :widths: 24 19 19 19 19

   * - Model
     - States
     - Rules fired
     - Generate and compile
     - Check
   * - ``ime_chain``
     - 1,827,880
     - 6,437,896
     - 31 to 80 s
     - 62 to 92 s
   * - ``ime_level_pipe``
     - 536,486
     - 1,253,564
     - 21 to 27 s
     - 11 to 56 s

The times come from four runs of ``make model`` on the eight-thread build
machine while it carried other jobs (load average between 4 and 20), so they
vary from run to run. The ``ime_level_pipe`` figures are from the two runs
since it took the buffer rows. Generated with two threads, its check took 45 s
to 47 s on the same machine, and under heavier load the check of ``ime_chain`` has
taken up to 130 s. The state and rule counts do not vary. The check of ``ime_chain``
includes its liveness pass.

What the models leave out
-------------------------

The chain model:

- One stale fetch per run, of the previous version of one node or counter
  block. Splices, forged content and replays of several nodes that agree with
  each other are not modelled. The hash is exact, so collisions cannot occur.
- One eviction per run besides the 24 start states. Runs that need two
  evictions in the middle of their chains are not explored, which keeps the
  model under five minutes.
- Three chains, one block per level-1 node, no sequence wrap, no credits, no
  re-encryption, no stop-loss persist and no memory errors.
- The counter level hashes an updated block in the step of the increment.
  Records reach the verifier in the step that creates them, and metadata reads
  and writes are atomic.

The level pipeline model:

- One level with two nodes, a one-line cache, a buffer of two entries, four
  rows and three chains, which is the smallest size at which two updates, a
  fetch and a release collide on one node while the other node is fetched.
  The counter level, the parent and the verifier are abstract. A release is
  offered at any time after the chain has left the level with its records,
  and the parent takes every message at once.
- A node of two entries, so a fill has two beats and a job reads its row over
  two cycles instead of the small build's four. A copy takes three cycles,
  one copy and one write-back are in flight at a time, and the large build's
  whole-node beat is not modelled apart.
- An entry write lands in its apply cycle. The design registers every store
  port a cycle ahead, and ``STORE_REREAD`` stands for the reads that this
  makes stale. Cache tags and the buffer table are in flops.
- No stale fetch (the chain model covers it), no eviction other than by a pop,
  no flush, no probe pins of level 1, no memory errors and no reset.
- At most one fetch beat or hash result a cycle, and the check job's AES
  passes as one step after the last beat.
