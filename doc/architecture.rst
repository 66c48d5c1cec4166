Esbjerg-IME architecture
========================

Esbjerg-IME encrypts and authenticates every 64-byte line that a host writes to
persistent memory, and it keeps enough state on chip to prove after a crash that nothing
in memory was replaced. A line is encrypted with AES-256 in counter mode and tagged with
a 64-bit GCM tag that travels in the memory's spare ECC bits. The counters behind the IVs
are split counters, one 4 KiB page to a 64-byte counter block, and the counter blocks are
the leaves of an 8-ary tree of CMAC entries. Only the 64-bit root of that tree is trusted
storage, and it is committed to a non-volatile register through a two-slot record.

The engine runs in one clock domain at 480 MHz. Two builds come from one configuration
struct, ``ime_pkg::ime_cfg_t``: a large one with a 512-bit bus and regions up to
512 GiB, for a CXL memory expander, and a small one with a 128-bit bus and regions up to
8 GiB, for an edge SoC. The port-level behaviour, the formats and every number that
verification needs are in the interface specification. This document explains how the
design gets there.

We take several mechanisms from "FPGA-Augmented Secure Crash-Consistent Non-Volatile
Memory" (Yu Zou, 2021). From its ARES chapter (Chapter 3) come split counters, a separate
tree cache for each level in which a read miss is not cached until verified, and stop-loss
counter persistence with recovery by trial decryption. From its HERMES chapter
(Chapter 4) come the per-level dataflow stages, the speculative buffers and the hit-aware
parallel verifier. Sizes, ciphers and benchmarks are ours.

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Unit
     - Job
   * - ime_axi_slv
     - Host AXI4 slave. Splits bursts into line requests, tracks IDs and returns responses
       in order per ID, keeps the same-line hazard table, merges partial writes by
       read-modify-write, and buffers read and write data
   * - ime_ctr_cache
     - Level 0. Non-blocking counter cache with MSHRs, the minor increment, counter-block
       hashing, stop-loss persistence, update credits and the overflow hand-off. It numbers
       every chain
   * - ime_aes
     - Round-pipelined AES-256 pipelines with stored round keys for both keys, the tagged
       request arbiter and the CMAC sequencer
   * - ime_ghash
     - The GF(2^128) multipliers, three stages each, with the stored powers of H, tag
       truncation and compare
   * - ime_line_dp
     - Counter-mode data path. Requests pads as soon as a counter is known, holds them
       until the ciphertext arrives, and produces or checks the tag
   * - ime_tree_lvl
     - One instance for each tree level: node cache, speculative buffer, update merging,
       node fetch and write-back, and hashing of fetched and updated nodes
   * - ime_pverify
     - Collects the check, expect and end records of every chain, compares them and
       releases chains in order
   * - ime_root
     - Root register and root buffer, the two-slot record commit, boot record selection,
       the power-fail drain and orderly shutdown
   * - ime_reenc
     - Re-encrypts one page under a new major while other pages keep flowing
   * - ime_recover
     - Boot recovery by trial decryption over several counter blocks at once, tree
       rebuild and root compare. The same sweep formats a new region
   * - ime_mem_mst
     - Memory AXI4 master. Metadata address map, same-address ordering for metadata, and
       QoS between data and metadata
   * - ime_csr
     - APB4 registers, the key port, the fault log and the interrupt
   * - ime_mode
     - The engine state. Takes the commands, the boot outcome and ``pf_warn_ni``, and
       sequences the drain and the orderly shutdown

RAMs sit behind the ``ime_ram_1p`` and ``ime_ram_1r1w`` wrappers, which become SRAM
macros above 4,096 bits. The counter cache, the lower tree caches, the read reorder data
and the pad storage are RAMs. Speculative buffer tags, MSHRs and the hazard table are
flops so they can be compared in parallel, while the buffered nodes are rows of their
level's node store.

The tag array of a tree level's node cache is a RAM as well once it passes 256 bits
(levels 1 to 3 of the small build and 1 to 6 of the large one), where the RAM wrapper
builds it from macros, with valid and dirty bits left in flops. Each lookup
gets its own copy, read a cycle ahead from the node it will look up next, so the level
still does one lookup of each kind a cycle. A smaller tag array stays in flops but is read
the same way, into a row register a lookup, to keep the set decode off the lookup paths.
Because the probe node from the counter cache is not known a cycle early, level 1
registers the probe and answers it in the next cycle from the tags of that cycle, which is
when the answer was due anyway.

A tree level keeps its cache lines and its speculative versions in one node store, eight
``ime_ram_1r1w`` banks of one 64-bit entry each. The rows past the cache lines are the
buffer rows, one for each buffer entry, followed by one shadow row for each buffer entry,
and the speculative buffer itself is a table in flops of node, sequence number and state
for each entry. Because the store is banked by entry, an update that merges into a
buffered version or updates a cached line writes one entry of its row, and so does a fold
into a version whose job has been submitted. A version made from a cached line or from a
sealed buffer entry is a copy, read from the source row and written with the new entry in
place once the read data is there. Hash jobs and the
expected entries of fetched children are taken from the store's read data when the
operation that read them finishes, and an expected entry goes to ime_pverify at once
instead of waiting in the chain queue.

Every pin of the store's macros is driven from a port register. The level decides each
store access a cycle ahead and registers its addresses, enables and write data, with one
set of address registers for each entry bank, so no register drives more than one bank's
macros. A read's data therefore comes two cycles after the operation was decided, and the
operation waits that long in a finish pipeline of two registers. Every store operation is
a central operation, and the next one starts only after the last has finished, so two
operations on one node never overlap in the store. Reads and writes pass through the same
one-cycle delay, so they reach the banks in the order in which they were decided.

A fetched node arrives without backpressure and goes straight to the write port registers,
unless an intake or a finishing operation writes the store in that cycle. Then it waits one
cycle in a fill register, and while that register is full the level starts no operation
that writes the store, so a waiting node always goes out in the next cycle. The buffer
entry counts as loaded from the cycle its node goes to the port.

A row that is being filled carries a mask of the entries that updates have written since
the fetch. The update that fetches the node writes its own entry into the new row at
intake, and a later update whose chain needs no expected entry from the node merges into
the row while the node is still on its way, where it used to wait for the check. The fill
writes the entries under the mask into the entry's shadow row and the others into the
buffer row, and the check reads each entry from the row that holds it as it arrived. The
check hash and the child's expected entry are therefore taken over the fetched node, while
the buffer row holds the newest version. Once the node has landed, the mask is frozen.
Updates, and chains that need an expected entry, then wait until the check has read the
row, and no version is copied from a row that is still being filled.

The chain queue keeps the hash result of each chain in a small ``ime_ram_1r1w`` beside its
state. A result is written through a port register, and the chain counts as hashed once
its result has landed. The head's result is read from an address that is registered as
the head moves, so a hashed chain leaves one cycle after it becomes the head.

A level's central operation has to fit one cycle at 480 MHz, so nothing in it depends on
the speculative buffer's head pointer. Each buffer entry keeps a newest flag, cleared when
a later entry of the same node is allocated, and a lookup by node is a one-hot OR of the
matching newest entries. An age matrix picks the oldest fetched entry for its check, and
whether each entry's seq has been released is registered a cycle ahead. A pop is decided
with its way (the node's own way on a hit, otherwise an invalid or unpinned victim), which
is registered while the entry's row is read, and it commits two cycles later by writing
the tags and the cache line and popping the buffer. Nothing else runs in between, so the
tags and pins that the choice saw still hold. A level-1 probe that arrives in between is
answered in the commit cycle from the tags before the write, so the level answers it off
chip if it names the victim. A pop waits for the write-back register to be free even when
it turns out not to need it.

The intake decision settles last, because it waits for the head chain's buffer and cache
lookups. The other operations are therefore chosen without it, and an intake, which is
only taken when none of them is, is added at the end. Where a next value depends on
whether the intake is taken (the next head chain, the next submit node and the next
buffer head, whose tag rows are read a cycle ahead), both outcomes are formed and the
decision picks one through a single mux. The node store's read address comes from the
head chain whenever no other operation reads the store, and the intake's write enables
wait for the decision, all of them into the port registers. A read for a chain that is
then not taken does no harm, because read data is only used through the finish pipeline.
The tag array itself is written only when a pop commits, from registered state, so its
write never waits for the decision either.

Read path
---------

A host read burst becomes line requests. Each line gets a slot in the reorder buffer, is
checked against the hazard table, and looks up its counter. On a counter hit the counter
is already trusted, and ime_line_dp asks ime_aes for the line's five blocks (the tag mask
and four pads). The data read goes to memory at the moment those blocks win the AES
arbiter, not before. After that grant the job can still wait in the AES issue queue behind
the CMAC passes in flight and the jobs ahead of it, so a line waits for its pads when
memory answers sooner than the premise derived in the interface specification, Limits and
flow control. The bench's 100-cycle memory is above it on both builds.

The read side keeps its lines in the line store (ime_line_store), which the write side
and ime_reenc use as well. A row holds one line as it came from memory, with
its user bits and error flag, and the five blocks of its pad job. Pad blocks are
registered and written a cycle after they leave ime_aes, so every pad RAM pin comes from a
flop, and the last block of a job marks the row's pads as in.

The tag is taken over the ciphertext, so GHASH needs no pad and does not wait for the
line to be whole. The memory master hands every R beat of a data read to the GHASH read
port in the cycle after it arrives, from the register the beat is taken into, with the
reader's tag, the beat index and the last flag. The index is counted per read slot as the
beat is taken, so it leaves a flop as well. A read beat always wins the multipliers and is
multiplied by its own power of H at once. On the large build a beat is the whole line and
the four multipliers take its four blocks. On the small build the single multiplier takes
one block a beat, and the 64-bit partial tag of each read slot waits in a small RAM row of
that slot between beats. Only the first 64 bits of a tag are kept, so only the top half of
each product is summed. A row is read a stage before the product comes out, and the two
writes that cannot be in that read yet are forwarded. Memory sends at most one beat a
cycle, so the multiplier never falls behind, and every read line is answered exactly four
cycles after its last beat with its unmasked tag. Writes and recovery use the multipliers
in the cycles without a read beat, as before, when reads took every beat they asked for.

The memory master writes the whole line into its row two cycles after its last beat. A
line whose pads are in is read from the store at once, from a registered row and enable,
so its check stage has the ciphertext, the pads and the user bits in the cycle the GHASH
answer comes. The compare stage applies the mask, compares with the user bits, and hands
the result to a register ahead of the plaintext queue. At most one line completes in a
cycle. A line that arrives before its pads, while another line waits, or when the
plaintext queue is full, joins a queue of waiting lines, and the store's read port takes
them in arrival order. A line therefore waits there only for its own pads and for lines
that arrived before it. We chose arrival order over a round robin because with a round
robin a line a few cycles late for its pads could be passed by every line arriving after
it. The GHASH answer of a waiting line is parked in a RAM by slot, and the compare stage
takes it from there, or from one of the two park registers while the RAM write cannot yet
be read. The plaintext waits for
the output in a RAM, written from registers in the cycle after the check stage, and the
queue entry follows a cycle later, so the head is never taken before its data can be read.

The budget from the last memory beat to the first host beat is 16 cycles in both builds,
with memory that answers no sooner than that premise. Both builds offer a line 12 cycles
after its last memory beat. The check stages add no wait for other lines. The line data
path has one output register for reads and partial writes' reads and another for write
completions and refused lines, and the host slave takes both every cycle, so no other line
costs a read a cycle there. The one exception, after a failed check, is given in the
interface specification under Limits and flow control.

A read line counts against the read limit from the moment the splitter cuts it off its
burst, and its slot is given back when the host takes the last R beat of its line, not
when the line leaves the reorder buffer. A count of lines between the splitter and the
host stops the splitter at the limit, so the two segments queued ahead of the slots and
the beats that wait in the output register and the three-beat R queue for RREADY all count.
The AR queue holds three bursts and the splitter a fourth, which is how many bursts the
port takes ahead of their lines.

A counter miss waits for its verification chain (below). Its pads may be computed from
the unverified counter, because pads never leave the engine.

Write path
----------

A full-line write looks up its counter. On a hit the minor is incremented in the cache.
On a miss the block is fetched and verified by a VERI chain, filled clean, and then
incremented. The line is encrypted under the new counter, its tag goes into WUSER, and the
write is issued. The counter block's new hash starts an UPD chain toward the root.

Both builds keep write lines in the same line store as the read side, one row for each
write slot. A write asks for its five blocks and its write data as soon as the counter
arrives, and both are written into its row as they land, the plaintext where a read keeps
its ciphertext. The pad blocks that the large build's four pipelines return in one cycle go
to the pad RAMs of their counter indices, so they never meet on a RAM. The write data is
registered and written a cycle after it arrives, which only delays the write. Lines then
leave in arrival order through the store's one read port, which is read twice for each
line. The first read feeds the GHASH write port and the second, once the tag is back, the
memory write. Both take the ciphertext from the store outputs through one xor with the
pads. The outputs hold while a request waits, and when the next read lands before the
request is taken they move into a skid stage of one line, so the port can read every
cycle and no more than that line is ever in flops. The unit bench measures back-to-back
writes against a 4-cycle memory at 0.366 lines a cycle on the large build and 0.174 on the
small one (``make test-line-dp``), well above the random-write rates the whole builds
reach.

A partial write first reads and checks the line, merges the new bytes into the
plaintext, and then follows the same path. The line stays locked in the hazard table from
the read to the write's completion, and nothing can slip in between.

The hazard table compares lines by a 12-bit tag, the low bits of the line index, so a read
slot keeps 12 bits rather than the whole line. Two lines that share a tag lie a multiple of
256 KiB apart, and a request to one of them waits for the other as if they were one line.
That costs a stall now and then but never reorders a line, and re-encryption's lock checks
use the same tags.

The host gets its B response once memory has answered the line's write and the increment
is in the counter cache. The chain reaches the root later, and the drain makes sure it
does so before power is lost. We return B early for throughput. Waiting for the root
would put about ten chained hashes, some 850 cycles, into every write, and with 64 writes
in flight that alone caps random writes below the 0.07 lines a cycle target.

A write line takes its slot when its W beats are complete and keeps it until the host takes
the burst's B, and the burst keeps its entry in the B table as long. A stalled BREADY
therefore holds the write lines in flight, whether a line finished before or after the
last W beat of its burst. The exception is a burst with more lines than there are slots (a
256-beat burst is 64 lines on the small build), which would never finish if its early
lines held their slots. When the write splitter takes a burst it works out the burst's
line count from its address, length, size and type, and the lines of a burst longer than
the limit give their slots back as soon as they finish. No legal INCR burst of the large
build has more than 64 lines, so there the exception is never used. As on the read side,
the AW queue and the splitter hold four bursts ahead of their lines.

Every increment takes an update credit, 64 in the large build. If the level-1 node of its
block is not on chip, the increment also takes one of 8 miss credits. The counter cache
learns this with a probe of level 1, which pins the node until the chain has passed that
level. A credit comes back when its chain ends. The miss credits bound the slow part of a
drain (see Budgets). The AES work that a drain must finish is bounded by one drain-cost
counter in AES passes, kept by the counter cache. An increment adds the passes of its chain
and its line, and more if it missed level 1, a counter fill adds those of its check and
its climb, and each gives them back when its chain ends or its block is filled. Work waits
while the counter is at its limit, which the configuration sets so that the hash work
never outlasts the longest chain (the interface specification derives the bound).

Counter cache
-------------

The counter cache is a pipeline of an entry and four stages. The entry admits one
operation (a fill, a page commit, a replayed or new request, or a sweep step), the first
stage reads the tag set, the second compares it and picks a way, the third reads the data
row, and the fourth answers, increments, persists and starts chains. Every pin of its
stores is driven from a register that the stage before decided. The tags sit in one RAM a
way, so a change writes only its own way, and every group of four ways has its own copy of
the tag pin registers, so no register drives the macros of more than four ways. The data
store of the large build is cut into eight banks of 256 rows, 16 macros each, and every bank
has its own address and enable registers. The stage registers and the data store's write
data load every cycle and carry no reset, because each user qualifies them by the stage's
valid or the write enable. The same holds for the other payload registers of the unit.

The pipeline does not forward. Instead an operation waits at the entry while an older one
that may change its set (a write, a fill, a commit or a sweep step) is still in one of the
four stages, so every tag and data read sees the stores as they will stand. Reads of
one block after another never wait, and a read after a write to its set waits at most
four cycles.

Wide values never sit in queues. A fetched block lands in the fetch store, one row an
MSHR, and is hashed from there. When its VERI chain has passed, the fill reads that row
and the victim's row in the same cycle, copies the block into the victim's way and hands
a dirty victim to the metadata request register. Fills enter at least two cycles apart, so
the victim of one fill has usually left the register when the next fill reaches the fourth
stage. A fill whose dirty victim still finds the register taken there changes nothing and
is retried. Releases come in bursts, because chains pass in order, and with one fill at a
time the mean counter fill latency of ``top_perf_random_write`` on the large build was
219.8 cycles. With fills two cycles apart it is 209.0 cycles (``make top-large``). Persists and sweep write-backs queue as
descriptors that name a data row, and the row is read when the request leaves, so a
later increment only makes the persisted block newer. A fill waits until no such write
is queued, so no descriptor ever reads a row that a fill has replaced. UPD hash jobs
queue the same way, and a write or commit to a set with a queued job waits until that
job has read its row, so every UPD chain carries the hash of the block as its own
increment left it. The hash request register and the metadata request register are the
only block-wide registers, and both are loaded from the stores. The side readers (the
hash loader and the metadata loader) use the data store's read port when the pipeline
leaves it free, and the entry leaves out one operation when a side reader has waited.

A request that misses joins the waiting list of the MSHR that fetches its block, and a
write of a page under re-encryption waits in the overflow list. The lists are linked
through one request RAM with an entry for every line request that can be outstanding (40
in the small build, 192 in the large one). A free entry is taken from a counter until every
entry has been used once and afterwards from a ring of returned entries, so allocation
never searches the entries. The RAM's pins are registered, so a popped request reaches the
entry two cycles after its pop, and the replay queue keeps room for two pops in flight.
Check records of fetched blocks wait as the MSHR index and the hash, and the sequence
number and block are read from the MSHR as the record leaves. The MSHR keeps them until it
is freed, which needs its fill and so the chain's pass, or a lock, under which no MSHR is
allocated again.

A sweep (after a lowered stop-loss interval, or for a shutdown) walks the sets first, so
its steps do not wait for one another at the entry. A drain drops it, because caches are
not written back in a drain, and it does not resume in HALTED. Steps already admitted finish, so
up to eleven write-backs (four in the stages, six queued descriptors and the request
register) may still leave after the drain has begun, and each gets its B before the cache
reports idle. The flush is then never reported done, and the interval in the record stays
the higher one until a later sweep has finished. The unit bench's case
``drain_refuses_overflow_waiters`` starts a flush over forty dirty blocks and lets the drain
begin after the first two write-backs.

Both builds move a counter block between the cache and the memory master as one 512-bit
transfer, because the memory master's ports carry whole blocks. The small build's
four 128-bit beats need a beat-wise metadata port and are not built yet.

Metadata path
-------------

The tree is walked by chains, not by recursion. A chain starts at level 0 with a sequence
number and climbs one level at a time, carrying (op, speculative, child fetched, node
index, entry offset, new entry). VERI chains fetch and check a counter block or node that
missed. UPD chains carry a changed block's new hash. Every level is a dataflow stage, in
the manner of the HERMES chapter, that passes the operation and its caching outcome
upward and lets a verification end at the first cached level.

Each level takes messages in chain order, looks them up, allocates buffer entries and
issues fetches in that order, and emits upward in that order. The work in between
(fetches and hashes) overlaps freely. A chain therefore sees exactly the node versions
that older chains made, which is what keeps the buffers and the verifier consistent. A
level looks for its node first in its speculative buffer, which holds the newest version,
then in its cache, and otherwise fetches it from memory.

What a level does with a message:

- If the child was fetched, it sends ime_pverify the parent entry it expects, taken from
  its node before this chain's update.
- A fetched node is hashed at once and the hash goes to ime_pverify as a check record.
  The buffer entry is allocated in chain order and filled when memory returns.
- A VERI chain ends at the first level where the node is cached or buffered. Otherwise
  the level forwards VERI with child fetched set.
- An UPD applies the new entry. A chain that is not speculative and hits in the cache
  updates the cache line and marks it dirty. Otherwise the new version is appended to the
  buffer and the chain is speculative from there up. Either way the level hashes the new
  node and forwards the hash.

ime_root acts as level H+1. An UPD from level H is the new root. It goes into the root
register if the chain is trusted and into the root buffer if it is speculative. For a
fetched level-H node, the newest root buffer entry, or the root register, supplies the
expected entry.

The tree caches follow the ARES chapter's policy. A node read on a miss is not put into
the cache until it is verified. A verification fill is clean and an update fill is dirty.
Each level has a cache of its own, sized for that level, and fills on one level cannot
evict nodes of another. In the large build levels 7 to 9 hold every node they have.

Speculative buffers and the verifier
------------------------------------

The speculative buffers let chains overlap without letting anything unverified into a
cache, which is the idea of the HERMES chapter. Unverified nodes, and nodes updated on top
of unverified ones, wait in a level's buffer until the verifier releases them.

The level where a chain ends sends an end record: the first cached level for a VERI
chain, the root for an UPD chain, and the merge level for a merged chain. ime_pverify
handles chains strictly in sequence order. A chain passes when its end record and all its
check records have arrived and every fetched hash equals the entry its parent expected.
The end record matters. Without it, a chain whose only fetch checks early could pass
before its entries at the upper levels exist, and those entries would never pop.

On a pass, every buffer pops each head entry whose sequence number is older than or equal
to the passed one. Popped entries fill the cache, clean after a VERI and dirty after an
UPD. The counter MSHR is filled and the root buffer pops into the root register. A
release never waits for a cache way. If the set is full, the released node is written to
memory instead, which is safe because it is verified.

Popping every older-or-equal head entry, not just one, matters once merging is in play.
Take chains 5, 6 and 7 updating uncached nodes A, B and A at one level. Chain 7 merges
into A's entry, so the buffer holds A with sequence 7 ahead of B with sequence 6. When
chain 6 passes the head does not match, and a one-entry pop would leave B stranded
behind A. With the older-or-equal rule, B pops on 6's release only once A has gone, and
both go on 7's release.

A VERI chain that ends at a trusted cache hit may fill its counter MSHR as soon as its
own checks match, before older chains pass. Without this early fill, a counter fill waits
behind every older update chain, and fills are already held up at random write rates near
0.02 lines a cycle. Buffer pops stay in order.

A failed check releases nothing. The fault is recorded and the region locks. The buffers
then hold unverified state that never reaches a cache, which is the behaviour we want
under attack.

ime_pverify keeps no hash or expected entry in flops beyond the register that takes each
record in. Every level has two RAMs indexed by the chain's slot, its seq modulo the window
of live chains (32 in the small build, 128 in the large one), one for check records and one
for expect records. A record is written into its row in the cycle after it arrives. A small
pool per level notes which halves still wait for a partner, with as many entries as
fetches can be open at that level, and a record that finds it full fails closed. The
second half of a pair queues its slot for the level's read register, both rows are read
together and compared in the next cycle, and an equal pair clears its open bit. A chain's
release therefore leaves the verifier five cycles after its last record arrives, one cycle
later than when the values sat in flops. The flops that remain are, for every slot, an open
bit per level and the ended, trusted, early and counter-pair bits. A check row keeps only
the index bits its level can have, three fewer for each level up, because a node has eight
children.

When several levels report a mismatch in one cycle, the fault names the oldest chain and,
within that chain, the lowest level. Each level's slot is turned into its distance from the
head, and a tree of two-way picks keeps the nearer record, or the lower level on a tie, so
the choice takes a logarithmic number of compares rather than one for every pair of
levels. The region locks in the cycle of the first mismatch, but a lower pair of the same
chain may still be open and fail later, so the verifier keeps the failed chain's slot and
its lowest bad level and lowers the level when a later bad record of that chain is lower.
The fault settles once no pair of the chain below that level is open, and its node index is
then read back from the check row, four cycles after the lock when nothing below is open.
Until the fault is reported the counter cache holds its waiting lists instead of refusing
them, so the failed request's SLVERR never comes before the fault log.

The early release looks for the oldest trusted candidate above the head slot and, if there
is none, below it. Each half is a tree of two-way picks over the slots, so the search grows
with the logarithm of the window rather than with the window itself.

Merging
-------

The top levels have one node each, and every write passes through them. If each update
hashed its own version, the top nodes would cost one hash per write and a speculative
chain at the top would make every later chain queue behind it. We merge instead.

ime_tree_lvl alone owns merging, and it keeps at most one hash job per node inside
ime_aes. An update that arrives while a job is out is applied to the newest version of the
node. A trusted update goes into the cache line. A speculative one goes into the newest
buffer entry of that node if that entry's job has not been submitted yet, and the entry
takes the newer chain's sequence number, so it pops only when that chain passes.
Otherwise the update gets a new entry while the buffer has a free one, and folds into the
submitted version while the buffer is full. A fold writes its entry into the version's row
and gives the version the newer sequence number, as a merge does, and the node's next job
covers it. When the job returns, the level forwards its hash and, if the node has changed
since, submits one job on the newest version for the newest chain. The older chains merged
or folded into it end at this level, and their credits return.

Copying while there is room lets each version pop as soon as its own chain passes. A
folded version waits for the newest chain folded into it and holds every entry behind it
in the ring, which under steady traffic to a hot node could be for long. Folding only when
the buffer is full keeps chains on a shared path from queueing for entries, where each
would then climb with a hash of its own, one after another. The fold waits for nothing in
the store, because every store operation is central and the job's read of the row has
finished before the next intake starts.

A merged chain that fetched the node at the merge level is the exception. Ending it there
would drop the fetched node's check, because the newer chain's record covers only its own
update. Such a chain instead continues upward as VERI with child fetched set, ahead of the
newer update, and ends where a VERI would.

Merging inside the level, and not in a copy of the message waiting in the AES arbiter, is
deliberate. A copy made before a merge lacks the merged entry, and the root would lose a
write that already has its B.

Pinning
-------

A node or counter block whose newest hash has not yet been applied at its parent stays on
chip, either in its buffer or as a pinned cache line. If it were evicted and fetched
again, it would be checked against the stale parent entry and raise a false fault. Pins
are released when the parent has applied the hash. The level-1 probe used for the miss
credit pins in the same way.

A probe that finds its node in the level-1 cache pins the line by a count kept beside its
tag, next to the valid and dirty bits. A line with a count is never a victim and is not
written back by a flush, so any number of probes can hold cached nodes, and a probe of a
cached node is answered on chip unless the line is being evicted in that very cycle. Only
a node that is buffered but not cached takes one of the pin slots (eight in the large
build, four in the small one). When such a node is released into the cache, the slot's
pins move onto its line and the slot is free again. The chain of the increment gives its
pins back when level 1 takes it in, from the node's slot first and then from its line.
The count is as wide as the update credits need (7 bits in the large build), so it cannot
fill up while every credit is pinned on one node.

A pin, an unpin or a move of pins is registered in the cycle it is decided, and only the
count of its own line is written in the next cycle, through one read multiplexer and one
adder per kind of event. While an event waits in its register, a pending pin or move
counts as a pin on its line and a pending unpin is left out, so victim choice, the flush
and the full-count check never see fewer pins than a line holds. The release of a pin
thus shows one cycle later than it otherwise would, which can only keep a line on chip
for one more cycle.

Persistence
-----------

The root is committed to a two-slot non-volatile record. A record holds a magic value, a
sequence number, the root, a state, the format generation, the region size and the
stop-loss interval. Slots alternate, a slot write is atomic, and at boot ime_root takes
the valid record with the newer sequence number.

The record state tells the next boot what memory can be trusted to hold:

- CLEAN after an orderly shutdown. Every dirty block and node is in memory. The next
  boot runs at once with empty caches that fill on demand against the root.
- CLOSED when no write is live: after a drain, an idle commit, the end of a recovery or a
  format, and after a lock whose chains all passed. The next boot recovers. After a failed
  counter-block or node check or a given-up page only a format commits again.
- OPEN before the first increment while the newest record is not OPEN. The next boot
  locks the region.
- FORMATTING at the start of a format. The next boot asks for a format.

The OPEN record is what makes an unwarned power loss safe. Without it, memory written
after the last CLOSED commit would be ahead of the root, and a restored old memory image
would be accepted with repeated IVs. With it, the only way back from an unwarned loss is a
format. An idle commit of a CLOSED record, after IDLE_CYCLES with nothing live, means that
a reset at a quiet moment recovers without a warning.

A page that re-encryption gives up leaves moved lines under (major+1, 0) that no block
covers, while the root still holds the old major. A CLOSED record after that would let a
memory that restored the old page pass recovery, and the page's next overflow would hand
out (major+1, 0) again. ime_reenc therefore keeps a give-up flag until reset, and ime_top
ORs it with the metadata failure into the inputs of ime_mode and ime_root that bar every
commit. The page was handed over by an increment, which committed OPEN first, so the next
boot locks and a format follows under a new generation.

ime_root keeps one record, the newest, without its magic and reserved bits. At boot slot 0
is read into it and only the seq and validity of slot 0 are kept aside. A valid slot 1
then replaces it, and if slot 0 turns out to be the newer one after all, slot 0 is read a
third time. A commit replaces the record when the port takes it. Whether the root has
changed since the last commit is a flag, set by every write of the root register and
cleared by a commit, so the idle commit compares no roots.

The root buffer stays in flops, four entries in the small build and eight in the large
one. A release pops every older-or-equal entry into the root register at once, and a RAM
with a registered read could only give the head entry in that cycle. The newest root, for
the expect records, is a register of its own beside the buffer. Expect and end records
leave through one register each, and a chain waits while either holds a record that the
verifier has not taken.

Counter blocks are persisted every N updates, N from 1 to 8 and set at run time. A block
in memory lags its lines by at most N-1 increments once the persist has landed. Recovery
uses the N stored in the record, so a lowered N is committed only after every block dirty
under the old N has been written back, and a raised N is committed at once.

The drain is the second half of the early B response. When ``pf_warn_ni`` falls, the host
port stops taking requests, lines that already have their increment complete, and lines
still waiting for anything get SLVERR. Reads are not waited for. A re-encryption in
progress completes. Every chain then ends, every write gets its B, and a CLOSED record is
committed. Caches are not written back, because recovery makes up for them. A drain during
format or recovery stops the sweep and commits nothing, so the next boot starts that step
again. A drain while locked commits nothing unless the lock came from a data tag, every
chain passes and no page was given up.

An orderly shutdown drains in the same way, then writes back every dirty counter block and
node and commits CLEAN.

Engine mode
-----------

ime_mode keeps the engine state that STATUS.STATE shows. It takes the START, FORMAT and
SHUTDOWN pulses from ime_csr, the boot outcome from ime_root, the lock and ``pf_warn_ni``.
It tells the host slave whether the engine is running and whether new AW and AR may be
accepted, and it asks ime_root for the CLOSED and CLEAN commits.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - State
     - What happens
   * - STOPPED
     - After reset. START with the keys ready moves to BOOTING, and any other command is
       refused
   * - BOOTING
     - ime_root reads both slots. A CLEAN record leads to RUNNING, a CLOSED one to
       RECOVERING, and anything else back to STOPPED with NEED_FORMAT or CONFIG_ERR set
       (an OPEN record also locks)
   * - RUNNING
     - The host is served. ``pf_warn_ni`` low moves to DRAINING, and SHUTDOWN while not
       locked moves to SHUTTING_DOWN
   * - DRAINING
     - The host port is closed. The mode waits until every write that has its counter has
       had its memory B and every chain has ended, then asks for a CLOSED commit. If a
       counter-block, node or root check has failed or a page was given up it commits
       nothing
   * - SHUTTING_DOWN
     - The counter cache and every tree level write back their dirty lines while the live
       writes and chains finish, and then a CLEAN record is committed. ``pf_warn_ni`` low
       turns the shutdown into a drain
   * - HALTED
     - ``drain_done_o`` is high and every command is refused until reset
   * - FORMATTING
     - Entered by FORMAT from STOPPED, or from RUNNING while locked. The mode waits until
       no write or chain is live, asks for a FORMATTING commit, starts the ime_recover
       sweep, loads the new root into ime_root and asks for a CLOSED commit. It ends in
       RUNNING, or in STOPPED when the format was issued while locked
   * - RECOVERING
     - Entered from BOOTING on a CLOSED record. The sweep runs with the record's N and
       root, and a passing one is followed by a CLOSED commit and RUNNING. A failing one
       returns to STOPPED with the lock set by the fault. ``pf_warn_ni`` low in either
       sweep halts it, waits for its outstanding requests and every memory write, and
       enters HALTED without a commit. The halt reaches the sweep from a flop, one cycle
       after the warning, so the warning pin has no path into the AES request ports

The drain's wait uses three signals. A counter goes up when a write line gets its counter
and down when that line completes after its memory B. A quiet signal says that the counter
cache, the tree levels and the memory master are idle, no chain is live and ime_root has no
commit in progress. The host slave says whether any accepted write burst has not had its B
taken by the host, from its AW queue until the B handshake. That third signal covers lines
still in the slave's line-request queue, which the other two do not see. Lines wait there
after reset on the large build for about 256 cycles, while the counter cache clears its tag
sets. In DRAINING and HALTED the host slave passes no write line to the
counter cache. A line in its write queue and a merged read-modify-write are finished with
SLVERR, one in each cycle without another write slot finish, and a line whose W data completes in
the drain takes no slot and only marks its burst SLVERR. Lines that wait in the counter
cache for a credit or a counter fill are replayed in the drain and refused.

Re-encryption
-------------

A minor that would pass its largest value parks the write in the counter cache's overflow
list and hands the page, with its counter block, to ime_reenc. One page is re-encrypted at
a time. Until the page is committed, every write of the page parks in the same list and
the page's cache line is pinned, and a page that overflows meanwhile parks too and is
handed over after the first one.

ime_reenc first holds every line of the page against new host requests in the host
slave's hazard table. It then asks for one line a cycle, and the table grants a line once
no live read or write needs it. The scan steps from each line to the next one still
wanted, so a line refused because an earlier request needs it is asked again within a few
cycles rather than after all 64. A write parked in the overflow list is skipped, because it
has not touched the line yet (otherwise a waiting write would hold the lock that
re-encryption needs). The hazard table knows which writes wait in the counter cache
because each write slot is marked from its line request until the counter cache answers
it. A granted line asks the AES re-encryption class for its old pads, with the minor
taken from the counter cache's block, which stays as handed over until the page is done.
The data read follows that grant, and the new pads are asked for right after. Lines, pads
and new tags wait in RAMs indexed by the line's offset: the line store (ime_line_store),
with two sets of pad banks, one for each Ctr5 job, and a tag RAM beside it. Three bitmaps
mark each line's data and its two pad jobs as in, and the lowest line with all three is
next. It is read
from the store twice in a row, once for the old check (the stored ciphertext, old mask
and stored tag to the GHASH recovery port) and once for the new tag (C xor P_old xor
P_new with the new mask). Only a line whose old check passes gets its new tag into the tag
RAM and its place in a short queue, from which a third read forms the write. Its B marks
the line moved and releases its lock. A line that fails its check goes into a 64-bit set
of waiting lines, which sends it to the read queue again, lowest line first and ahead of
new lines, and its new data makes it ready once more. Its pads stay in the store, so a
re-read needs no AES job. A second
set marks the lines already read twice, and a line that fails again gives the page up.
Lines therefore overlap freely, and the AES share and the memory latency set the page
time. The store is read from registers and only into an empty output stage, so that the
macro pins come from flops, which costs a cycle between reads and about five cycles a line.
On the small build a GHASH job takes four beats of the one multiplier, so a check holds
the output stage for about 9 cycles. A page whose lines fail their first read needs two
checks a line there and is set by its checks rather than by its AES share. Its re-reads
take no AES work, so the drain bound's terms and totals stay as they are (the interface
specification, section Re-encryption, derives the page's time).

The moved bitmap goes to the line data path. A read answered from the old block (its
major is the old one) of a moved line is decrypted under (major+1, 0). Once all 64 lines
have moved, the counter cache commits the page through its pipeline like an increment. It
writes (major+1, all minors 0) into the pinned line, persists it, starts an update chain
and then replays the overflow list, so the parked writes continue from minor 0. The new
block's major differs from the one the bitmap names, so reads answered after the commit
use their counter as given.

ime_reenc has a data port of its own on ime_mem_mst (port 2), while it shares the GHASH
recovery port with ime_recover. Recovery runs only at boot and re-encryption only while
running, so the port follows the recovery's busy flag, and an assertion checks that the two
are never active together. In a drain the counter cache starts no new page and refuses the
writes that wait for an overflowing page. A page already handed over completes, and its
commit takes credits even in the drain, because the page must be committed.

Recovery and format
-------------------

Recovery follows the ARES chapter, which takes it from earlier work on stop-loss counters.
For each counter block ime_recover reads the stored block and its 64 lines. It computes
each line's GHASH once and tries minors from the stored value up to N ahead, each trial
costing one AES block for the tag mask. Because the tag check covers the whole ciphertext,
a match identifies the minor without decrypting anything. A record's lag is at most N-1,
so the last trial is a margin. Several blocks are recovered at once, one for each AES
pipeline. The found counters are written back, the tree is rebuilt bottom up and written,
and the new root must equal the record's. A line that matches no trial, or a root that
differs, is an integrity fault and locks the region.

Format reuses the sweep. It commits a FORMATTING record with the next generation, writes
every line as encrypted zeros under minor zero and a major whose top 16 bits are the
generation, writes the counter blocks, builds the tree, and commits CLOSED. Because the
generation only grows, formatting a region again under the same key cannot repeat an IV.

ime_recover has three sides, and lines move through them in line order. A line takes the
ring slot of its line number modulo 32 (small) or 64 (large) from its read until it is
finished. The line side (ime_recover_lines) reads the line into five line banks, the four
cipher blocks and the stored tag, and once the line's counter block is stored it sends the
line's GHASH with the stored tag as the mask, so the truncated answer is the stored tag
xor the line's GHASH. The stored minor rides in the request's tag. The trial side
(ime_recover_trials) writes each answer into a ring RAM at the line's slot, with one copy
for the trial requests and one for each AES lane. It asks for the tag masks of all minors
from the stored one to N ahead back to back, each a single AES block tagged with the slot
and the trial number. Results return in request order, each lane compares the first 64
bits of its mask with the row of its slot, and the lanes finish lines in order with the
minor of the first match or as a failure. A line's read error ends the sweep at the
GHASH, and a line with no match ends it at its last trial.

The tree side (ime_recover_tree) keeps a node store of eight 64-bit entry banks with one
row for each block slot (two small, one per AES pipeline large) and one for the node being
filled at each level. A block slot is read from memory into its row, the line side takes
the stored minors from that row, and a packer (ime_recover_pack) writes the found minors
over it entry by entry as lines finish, which is safe because an entry is rewritten only
after all of its minors were read. A finished row is a job: it is read once, written to
memory and hashed, with the store's outputs as the data of both requests, and the hash
lands as one entry in the parent's row, which the first child's job clears. One job and
one hash are in flight at a time. In format a block row is written with the generation's
block in two steps, and the line side takes one Ctr5 job a line, whose J1 is the tag mask
and whose other pads are the cipher blocks of a zero line, then a GHASH job and the line
write with the tag from the ring. The memory master's answers are registered before the
control logic, while line and block data go straight into their RAMs. A halt stops new
requests and waits only for those already issued, and a sweep ends only once every write
it issued has its B, so the CLOSED commit that follows covers them.

Errors
------

A failed tag, counter-block or node check, a failed recovery trial, a root mismatch and an
OPEN record at boot all record the address and kind in the fault log, raise the
interrupt, and lock the region until reset. The request that saw the failure and every
later request get SLVERR with the poison pattern (every byte 0xDE). Writes accepted after
the lock never reach memory. Writes that were already incremented finish and their chains
end, and if every chain passes a CLOSED record is committed. That keeps a single bad read
from making the region unrecoverable after reset. A failed metadata check withholds the
commit, because the chains behind it can never pass, and so does a given-up page.

An error response from memory on a data line gives SLVERR and a ``FaultMemError`` report
without a lock, since the engine cannot tell a media error from an attack on that line
and a later read will check it anyway. On a metadata line it counts as a failed check. An
address outside the region gets DECERR without locking.

AES and GHASH sharing
---------------------

All AES work goes through ime_aes. Single blocks (recovery trials), five-block counter
jobs (pads and tag masks) and CMAC jobs (counter blocks and nodes) are tagged requests
from class ports. An 80-byte CMAC message is five whole blocks, and a hash is five chained
passes with the subkey K1, which is derived at key load. The CMAC sequencer keeps the
messages of its jobs in one RAM a pipeline. A pass leaving a pipeline re-enters it in the
same cycle, before new work, so its chaining value travels with it and is never stored,
and a hash loops through the 15 stages five times. Every pipeline has 16 job slots, one more than its 15 stages, so hashing can fill
a pipeline (64 jobs in the large build, 16 in the small one). A weighted arbiter divides
the pipelines between read pads, write pads, hashes, re-encryption and recovery, so that no
class starves and a sequential read stream gets the pipelines it needs. During a power-fail
drain chain hashes and re-encryption go ahead of every other class, and re-encryption wins
two grants in three while it asks, because the drain bound gives its page a fixed time (the
interface specification, section Re-encryption, has the rule).

The arbiter's grant is registered. A port sees ready in the cycle after it was chosen, and
that ready comes from the grant flop and from flops of ime_aes only (the key loaded, room in
the issue queue, a free CMAC slot), picked by the key and kind of the port's own request. One
requester's valid therefore never reaches another requester's ready in the same cycle. The
arbiter keeps choosing a port while it asks, including in the cycle its request is taken, so
a port that streams requests is served every cycle. A port that stops after that cycle
leaves one grant unused. The arbiter chooses a CMAC job only when a slot stays free beside a
CMAC grant that is still out, and it chooses nothing unless the issue queue will have room in
the next cycle.

The taken job is picked from the ports by an AND-OR over the registered one-hot grant and
goes into the issue queue, which holds the job being spread over the pipelines and at most
two more on the small build (four more on the large build). Dispatch looks at the oldest
two jobs on the small build and the oldest four on the large build. A hash job's 64-byte child is
registered in the cycle it is taken and written into its slot in the next, so the message
RAM's pins are driven from flops.

Each pipeline stage holds one round. The S-boxes use the published depth-16 gate network
of Boyar and Peralta (34 ANDs and 94 XORs and XNORs), which inverts in GF((2^4)^2) with
its linear maps merged into shared XORs. Each round stage holds the round key of both keys
in flops and picks one by the key select that travels with the block. One iterative key
schedule with four S-boxes serves both keys. A loaded key waits until no block under the
old key of its role is queued or in a pipeline, and then shifts one round key a cycle into
the registers of its role, so that each register loads from its neighbour. A key of the other role that arrives meanwhile is held in a
256-bit register and expanded next, so both keys can be loaded back to back. After the 15
round keys, one pass of the zero block gives E(0), which is H for the data key and L, the
source of K1, for the tree key.

GHASH over four ciphertext blocks and the length block is written as
C1 H^5 + C2 H^4 + C3 H^3 + C4 H^2 + L H. H^2 to H^5 and L H are computed once when the
data key is loaded. A line then needs four independent multiplies instead of a serial chain
of five. The large build has four multipliers, one line a cycle. The small build has one,
and read beats take priority on it, each multiplied as it arrives from memory.

Each multiplier is cut into three stages and uses two levels of Karatsuba, so a product
is nine 32 by 32 carry-less products. Each stage takes a third of the first operand's bits
in all nine of them and adds its partial products to the nine 63-bit sums it passes on.
Recombining the products and reducing the result are linear, so the last stage does both
once, for the whole product.

Tags replace the truncated HMAC-SHA1 of the reference designs, which cost hundreds of
cycles a line. Tree hashing uses CMAC on the same AES pipelines, and the engine carries no
second hash core.

Memory master
-------------

ime_mem_mst turns whole-line requests into single-line AXI4 bursts. Data lines keep their
host addresses. Counter blocks and each tree level lie in a metadata window at a base set
by register, with the level sizes fixed by the build's largest region. Data and metadata
use separate ID ranges. Metadata reads that unblock chains go first, data next, and
write-backs last, with an age limit so write-backs cannot starve. The master keeps
same-address order for metadata: a read waits for an earlier write's B, a write waits until
an earlier read has its data, and two writes to one address stay on one ID or the later
replaces the queued one. Without this, two persists of one counter block on different IDs
could land out of order and a later fetch would fail its check, and a read issued just
ahead of a write (re-encryption and recovery make such pairs) could return the new
content. WUSER carries the tag, on the first beat of a line on the 128-bit bus.

The master keeps no metadata line per port. The ready of every metadata port is one bit
of a register in which at most one bit is set, so a ready never depends on any request of
the same cycle. Every owner holds a refused request, valid and unchanged, until it is
taken, and an assertion at the master checks this. A port whose request was refused in
the last cycle is therefore granted for the next cycle, and its request is read through a
one-hot AND-OR of the ports when it is taken. The port granted last stays ready while no
other port waits, so a lone port streams one request a cycle, and ports that stream
together take the cycles in turn. The first request of a port that was not the last one
granted waits two cycles for its grant. Ports that wait with a read are granted ahead of ports
that wait with a write, until a write has waited 64 cycles, and then that write takes the
next grant. This keeps fetches, which unblock chains, from queueing behind write-backs,
above all during a drain. The order is among waiting requests only: a port that is already
ready keeps streaming, and a read port that was just served waits a cycle before it counts
as waiting again, so a write can be granted between two reads of a busy read port. The unit
bench case ``meta_reads_before_writes`` checks the order, and an assertion in the intake
checks that a write is granted beside a waiting read only past its age limit.

A taken request goes into a four-entry queue with its kind, port, tag, level and index.
A write also takes a free row of the write table when it is taken, and its line passes
one register into that row of the table's RAM in the next cycle. A port is granted only while the queue and the free rows have room
both for a request taken in this cycle and for one taken in the next. The head of the queue
leaves as a read once no write of its address is in the table, or it enters the table as a
write. Metadata requests are therefore ordered by the cycle in which the master takes them,
whatever their port. A write whose address has a read in flight enters the table all the
same and is not issued until that read's line has returned. A read whose address has a
write in the table waits at the head until that write's B, and holds the requests behind
it. So does a write with two reads of its address in flight, for one read latency. Both
cases need requests to one address close together, which is rare.

The reads in flight are compared with a write by a 12-bit key rather than by their whole
address. The key folds the level and index together by XOR, bits i, i+12 and i+24 into
bit i, so a write can also wait for a read of another address that shares its key. That
costs the write one read latency and never lets a write pass a read of its own address.
With 88 metadata reads in flight on the large build, about one write in 50 waits in this
way. Level 0 has the most blocks, so the master keeps an index of
``region_log2_max - 12`` bits (21 in the small build and 27 in the large build), and an
assertion checks that no owner sends a larger one.

The write table keeps the address, port, tag and state of each row in flops and the lines
in the RAM. A write that replaces a queued one takes over that row's age, and the replaced
row waits for its answer like a row whose write has its B. A metadata
line leaves for the bus from the RAM output, whose read address and enable are registered,
one beat at a time as W takes it. The write stage holds a data line in its own register
until the last beat has gone and the address is in the AW queue, so a W beat can lead its
address by a cycle, which AXI4 allows.

Each class of answer has one bus that all its ports share (``data_rd_rsp_o``,
``data_wr_rsp_o`` and ``meta_rsp_o``), and a port takes the answer in a cycle where its
own valid is set. We steer a read line by its ID. Each port reads under its own range of
IDs, with the class in the top bit, the port above the tag and the requester's own tag in
the low bits, so the ID of a read needs no table and no ID is taken from a pool. The R
beat's ID is registered with the beat and again with the whole line, and each port's
valid is a compare of those flops with the port number, and the answer's tag is their low
bits. The valids therefore come from a few gates after flops, in the same cycle as before.
An earlier version kept each read's port and tag in a small RAM read at the line's last
beat. Its output drove every port's valid, and the whole large build missed 480 MHz on
those paths alone. The interface specification lists the ranges under Memory IDs. The read slot of
a line, used for the lane RAMs and the keys of reads in flight, is the port's first slot
plus the tag, and it is worked out from the ID as the R beat arrives. The beat's index in
its line is counted per read slot at the same time and registered with the beat. Every
registered data beat also leaves on a beat bus (``data_rd_beat_o``) with a valid for each
data port, decoded from the same ID flops, and the line data path's port of it feeds the
GHASH read port.

A metadata write answer carries the written block or node index in the low 34 bits of its
data, and its other data bits are those of the read line bus and mean nothing. The
answer's tag has only 8 bits, and a client logs a failed write with the whole index. A row
whose write has its B, or was replaced, stays taken until its answer has left. Answers
leave one at a time through one register, in cycles without a metadata read line, because
a read line cannot wait. A B is therefore taken in the cycle after it arrives whatever the
answers are doing, and BREADY stays high outside reset.

Budgets
-------

.. list-table::
   :header-rows: 1
   :widths: 22 56 22

   * - Item
     - Estimate
     - Limit
   * - Sequential reads, warm counters
     - 5 AES blocks and 4 multiplies a line, a ceiling of 0.8 lines a cycle with 4
       pipelines
     - At least 0.75 lines a cycle
   * - Random writes, 512 GiB region, warm tree
     - About 25 AES blocks a write plus about 0.4 blocks a cycle for the merged top
       levels, a ceiling near 0.14 lines a cycle
     - At least 0.07 lines a cycle
   * - Write latency with the early B
     - About 380 cycles on a counter miss, so 64 writes sustain about 0.16 lines a cycle
     -
   * - Read check latency
     - Beat register 1, GHASH 3, answer 1, compare 1, queue 1, output 1, reorder buffer 3,
       R queue 1, 12 cycles on both builds, with pads in when the line reaches the line
       store, which memory that answers no sooner than the premise of the interface
       specification gives
     - At most 16 cycles
   * - Drain, large build
     - Derived term by term in the interface specification, 3,684 cycles with 64 update
       credits, 8 miss credits and a drain-cost limit of 4,400 AES passes
     - At most 4,096 cycles, with credits chosen to stay under 3,900
   * - Drain, small build
     - Derived the same way, 3,656 cycles with 16 update credits, 4 miss credits and a
       drain-cost limit of 960 AES passes
     - At most 4,096 cycles
   * - Small build area
     - AES pipeline about 47k cells with a compact S-box, multiplier about 35k (less with
       one Karatsuba level), buffer and small cache data in RAMs with tags in flops, the
       rest about 60k
     - Under 200k cells

The miss credits exist because the update credits alone do not bound the drain. Take 64
live chains that each miss level 1 under a different level-7 node. Each fetches and checks
several levels, and each of the 8 buffer entries at a level is held about 695 cycles, so
the 64 chains pass the buffers in eight rounds, about 5,600 cycles. With 16 such chains
there are two rounds, and ``top_drain_l1_miss_worst`` drained in 3,981 cycles. With 8, as
many as a buffer has entries, there is one round and it drained in 1,870 (``make
test-top-large``). The fewer miss credits cost random writes, which fell from 0.0518 to
0.0352 lines a cycle in ``top_perf_random_write``, because level-1 misses are common in its
window. The level-1 pin counts took it back to 0.0663, because a write whose level-1 node
is cached or buffered takes no miss credit.

The write target is measured with random full-line writes in a region configured at
512 GiB, over the largest power-of-two window whose tree nodes fit every level's cache
(64 MiB in the large build), after one warming pass. A 16 MiB window and uniform writes
over the whole 512 GiB are reported beside it. The uniform case misses the four lowest
tree levels on nearly every write and is capped near 0.03 lines a cycle by the speculative
buffers.

Where random-write time goes
----------------------------

The random-write cases of the top-level bench (``top_perf_random_write`` and its 16 MiB and
uniform companions, in ``make test-top-large`` and ``make test-top-small``) print counters
read from the design beside each figure. We use them to find the resource that holds the
write rate down. The figures below are from those targets with seed 1, on the window case,
before and after the CMAC slots were doubled (32 to 64 large, 8 to 16 small). Shares
are of cycles, and AES use is of pipeline input slots.

.. list-table::
   :header-rows: 1
   :widths: 40 15 15 15 15

   * - Counter, window case
     - Large, 32 slots
     - Large, 64 slots
     - Small, 8 slots
     - Small, 16 slots
   * - Lines a cycle (target 0.07, large)
     - 0.0557
     - 0.0566
     - 0.0130
     - 0.0170
   * - AES input slots used for hashes, for pads
     - 0.461, 0.070
     - 0.467, 0.071
     - 0.508, 0.065
     - 0.618, 0.085
   * - CMAC jobs in flight, mean and peak
     - 28.4, 32
     - 28.7, 44
     - 7.8, 8
     - 9.8, 16
   * - Cycles with no free CMAC slot
     - 0.228
     - 0
     - 0.840
     - 0
   * - Level-1 probes, answered off chip
     - 5,304, 3,425
     - 5,300, 3,413
     - 1,225, 611
     - 1,165, 572
   * - Level-1 pin slots in use, mean of 8 (large) or 4 (small)
     - 6.4
     - 6.3
     - 3.2
     - 2.8
   * - Miss credits in use, mean of 16 (large) or 4 (small)
     - 14.5
     - 14.4
     - 2.7
     - 3.0
   * - Cycles with no miss credit free
     - 0.568
     - 0.546
     - 0.288
     - 0.397
   * - Counter MSHRs in use, mean of 16 (large) or 4 (small)
     - 11.7
     - 11.5
     - 3.5
     - 3.1
   * - Cycles with no MSHR free
     - 0.326
     - 0.338
     - 0.742
     - 0.560
   * - Counter fill latency from miss to fill, mean and peak
     - 206, 465
     - 197, 288
     - 290, 606
     - 199, 259
   * - Update credits in use, mean and peak of 64 (large) or 16 (small)
     - 33.5, 44
     - 33.0, 47
     - 10.5, 15
     - 10.3, 16
   * - Busiest tree level's central operation (level 1)
     - 0.264
     - 0.269
     - 0.062
     - 0.081

A large-build write costs its five pad blocks and about 33 hash blocks, the counter block's
check, its new hash and one node job at each level up to where the update merges. The
update chains end at levels 4 and 5 (1,057 and 1,455 of them, after 379 and 445 cycles) or
at the root (721, after 852 cycles), and a counter check ends at level 1 after about 80
cycles. The speculative buffers stay empty in the window case, because every node is
cached and trusted, and no level's central operation is busy more than 27 % of cycles.

With 32 slots the CMAC jobs did look like the limit, 89 % occupied with none free in 23 %
of cycles, while the pipelines were only half used. Doubling the slots removed every wait
for a slot but left the jobs in flight at about 29 and moved the large figure by 1.6 %.
The hash service is not the limit on the large build. The small build, with one pipeline,
gained 31 %.

The limit is the miss credits, and behind them the level-1 pin slots. A write whose
level-1 node is found on chip is pinned there and needs no miss credit, but the pin table
holds eight nodes (four small). When it is full the probe answers off chip. In the window
case every off-chip answer we counted was such a refusal of a node that was in fact cached
(3,413 of 5,300 probes on the large build). Those writes each take one of the 16 miss
credits and hold it for the life of the update chain, about 510 cycles on average. With
14.4 credits in use that is 0.028 writes a cycle, about half the writes, and 16 credits
cap them at 0.031. The miss credits are exhausted in 55 % of cycles, and the MSHRs, which
wait behind them, in 34 %. The small build with 16 slots shows the same pattern (572 of
1,165 probes refused, no miss credit free in 40 % of cycles and no MSHR in 56 %). More
pin slots at level 1, or a pin shared by every probe of one node, should be the next
step, and we have not tried either.

Both are now in place, as the pin count beside each level-1 tag described under Pinning.
With it, ``top_perf_random_write`` on the large build reaches 0.0663 lines a cycle with
no probe of an on-chip node answered off chip (3,273 probes, none off chip), still short
of 0.07, and the worst drains grow past their bound (see the known issues).

Uniform writes over the whole region are limited as the budget predicts. On the large
build they reached 0.0101 lines a cycle both before and after the slot change
(``top_perf_random_write_uniform`` after it). The level-1 speculative buffer was full in
97 % of cycles, the mean counter fill latency was about 1,580 cycles and every MSHR was
busy in 99 % of cycles. The 16 MiB window (``top_perf_random_write_16mib``) went from
0.0653 to 0.0701 lines a cycle on the large build with the slots doubled.
