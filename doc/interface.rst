Esbjerg-IME interface specification
===================================

Esbjerg-IME sits between a host AXI4 port and an untrusted persistent memory on a
second AXI4 port. Every 64-byte line is stored encrypted with AES-256-GCM and carries a
64-bit tag in the memory's user bits. The counters that feed the IVs are protected by an
8-ary CMAC tree whose 64-bit root never leaves the chip, and the root is committed to a
non-volatile record port so that the region survives power loss. Software sees the engine
through APB4 registers, a write-only key port, a power-fail input and an interrupt.

This document specifies what is visible at those ports, fully enough to verify the engine
without reading its RTL. Where requests can meet on one line, counter block, tree node,
metadata address or the root, it gives the outcome or says that the order is free.

Builds
------

Two builds come from the configuration struct ``ime_pkg::ime_cfg_t``. A third, formal
configuration exists only for proofs and protocol models and is never shipped.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Parameter
     - Large (``CfgLarge``)
     - Small (``CfgSmall``)
     - Formal (``CfgFormal``)
   * - Host and memory data width
     - 512
     - 128
     - 128
   * - Largest region (``region_log2_max``)
     - 2^39 bytes (512 GiB)
     - 2^33 bytes (8 GiB)
     - 2^18 bytes (64 blocks)
   * - Tree levels above the counters, H
     - 9
     - 7
     - 2
   * - AES pipelines, GF(2^128) multipliers
     - 4, 4
     - 1, 1
     - abstracted
   * - Read and write lines in flight
     - 128, 64
     - 32, 8
     - 2, 2
   * - Counter cache
     - 2,048 lines, 8 ways, 16 MSHRs
     - 256 lines, 4 ways, 4 MSHRs
     - 2 lines
   * - Speculative buffer entries a level
     - 8
     - 4
     - 2
   * - Update credits, miss credits
     - 64, 8
     - 16, 4
     - 2, 1
   * - Minor counter width
     - 7
     - 7
     - 3
   * - Drain bound
     - 4,096 cycles
     - 4,096 cycles
     - 1,024 cycles

Conventions
-----------

Byte i of a 64-byte line, counter block or tree node is the byte at memory address
offset i and sits in bits [8i+7:8i] of its 512-bit vector, the usual AXI little-endian
byte lanes. A 128-bit AES or GF(2^128) block holds its byte 0 in bits [127:120]. A
line's block b (bytes 16b to 16b+15) is therefore byte-reversed against the line vector
(``ime_pkg::line_block``). In this document memory contents are written as hex bytes in
address order, byte 0 first, and 128-bit blocks as hex with byte 0 first, which is also
the block's value read as a big-endian integer. Where an SV vector is meant, it is named
with its bit range, such as [511:0], and printed most significant bit first.

The line index of a host byte address is the address divided by 64. Counter block b
covers lines 64b to 64b+63 (one 4 KiB page), and line l sits at offset l mod 64 of block
l / 64.

Ports
-----

The top is ``ime_top`` with parameters ``Cfg``, ``host_req_t``, ``host_rsp_t``,
``mem_req_t`` and ``mem_rsp_t``. The wrappers ``ime_top_large`` and ``ime_top_small``
fix them for the two builds and have the same port names.

.. list-table:: Top-level ports
   :header-rows: 1
   :widths: 16 6 22 22 34

   * - Port
     - Dir
     - Large build type
     - Small build type
     - Function
   * - ``clk_i``
     - in
     - logic
     - logic
     - The one clock, 480 MHz
   * - ``rst_ni``
     - in
     - logic
     - logic
     - Asynchronous reset, active low
   * - ``host_req_i``
     - in
     - ``host512_req_t``
     - ``host128_req_t``
     - Host AXI4 slave, requests
   * - ``host_rsp_o``
     - out
     - ``host512_rsp_t``
     - ``host128_rsp_t``
     - Host AXI4 slave, responses
   * - ``mem_req_o``
     - out
     - ``mem512_req_t``
     - ``mem128_req_t``
     - Memory AXI4 master, requests
   * - ``mem_rsp_i``
     - in
     - ``mem512_rsp_t``
     - ``mem128_rsp_t``
     - Memory AXI4 master, responses
   * - ``apb_req_i``
     - in
     - ``apb_req_t``
     - ``apb_req_t``
     - APB4 register requests
   * - ``apb_rsp_o``
     - out
     - ``apb_rsp_t``
     - ``apb_rsp_t``
     - APB4 register responses
   * - ``key_req_i``
     - in
     - ``key_req_t``
     - ``key_req_t``
     - Key port, valid and payload
   * - ``key_ready_o``
     - out
     - logic
     - logic
     - Key port ready
   * - ``nv_req_o``
     - out
     - ``nv_req_t``
     - ``nv_req_t``
     - Root record port, requests
   * - ``nv_rsp_i``
     - in
     - ``nv_rsp_t``
     - ``nv_rsp_t``
     - Root record port, ready and read data
   * - ``pf_warn_ni``
     - in
     - logic
     - logic
     - Power-fail warning, active low
   * - ``drain_done_o``
     - out
     - logic
     - logic
     - Drain or shutdown finished
   * - ``irq_o``
     - out
     - logic
     - logic
     - Interrupt, level, high while IRQ_STATUS and IRQ_ENABLE share a set bit

Every type is in ``ime_pkg``. The AXI structs carry one field per AXI signal with the
usual names (``aw``, ``aw_valid``, ``w``, ``w_valid``, ``b_ready``, ``ar``, ``ar_valid``,
``r_ready`` in the request and ``aw_ready``, ``w_ready``, ``b_valid``, ``b``,
``ar_ready``, ``r_valid``, ``r`` in the response).

.. list-table:: AXI4 field widths
   :header-rows: 1
   :widths: 30 17 17 17 19

   * - Field
     - Host 512
     - Host 128
     - Memory 512
     - Memory 128
   * - ID (AW, AR, B, R)
     - 8
     - 8
     - 11
     - 11
   * - ADDR (AW, AR)
     - 48
     - 48
     - 48
     - 48
   * - LEN, SIZE, BURST, LOCK, CACHE, PROT, QOS
     - 8, 3, 2, 1, 4, 3, 4
     - same
     - same
     - same
   * - DATA (W, R)
     - 512
     - 128
     - 512
     - 128
   * - STRB (W)
     - 64
     - 16
     - 64
     - 16
   * - USER (W, R)
     - 1, ignored, zero
     - 1, ignored, zero
     - 64, line tag
     - 64, line tag
   * - RESP (B, R), LAST (W, R)
     - 2, 1
     - 2, 1
     - 2, 1
     - 2, 1

The AW, AR and B channels carry no user field. The APB4 port has a 12-bit ``paddr``,
32-bit ``pwdata`` and ``prdata``, ``pstrb``, ``pprot``, ``psel``, ``penable``,
``pwrite``, ``pready`` and ``pslverr``.

.. list-table:: Key and record port fields
   :header-rows: 1
   :widths: 25 20 55

   * - Field
     - Width
     - Meaning
   * - ``key_req_t.valid``
     - 1
     - A key is offered, transferred when ``valid`` and ``key_ready_o`` are both high
   * - ``key_req_t.sel``
     - 1
     - ``KeyData`` (0) or ``KeyTree`` (1)
   * - ``key_req_t.key``
     - 256
     - The AES-256 key, key byte 0 (as FIPS 197 numbers it) in bits [255:248]
   * - ``nv_req_t.valid``
     - 1
     - A request is offered, transferred when ``valid`` and ``nv_rsp_t.ready`` are high
   * - ``nv_req_t.write``
     - 1
     - 1 writes ``data`` to the slot, 0 reads the slot
   * - ``nv_req_t.slot``
     - 1
     - Slot 0 or slot 1
   * - ``nv_req_t.data``
     - 256
     - Record to write (``root_record_t``)
   * - ``nv_rsp_t.ready``
     - 1
     - The port takes the request this cycle
   * - ``nv_rsp_t.rvalid``
     - 1
     - Read data valid, one or more cycles after a read was transferred
   * - ``nv_rsp_t.rdata``
     - 256
     - The slot's record

Clock and reset
---------------

The engine runs in the single clock domain of ``clk_i``. ``rst_ni`` is asynchronous and
active low. It is synchronized on deassertion inside the engine, and the logic leaves
reset on the second rising edge of ``clk_i`` after ``rst_ni`` rises. Every other input is
synchronous to ``clk_i``, including ``pf_warn_ni``, which the system must synchronize.

Reset clears every register to its reset value, the engine state to STOPPED, both keys
(they must be loaded again), the counter and tree caches, the speculative buffers, the
root register, the credits, the fault log, LOCKED, the interrupt status and
``drain_done_o``. The memory contents and the two record slots are outside the engine
and survive. Whatever the engine had not committed is lost, and the next start follows
the newest record as described under Start and boot.

While the logic behind a port is in reset, that port accepts no transfer and offers none.
The host port holds AWREADY, WREADY and ARREADY low and BVALID and RVALID low. The memory
port holds AWVALID, WVALID and ARVALID low and BREADY and RREADY low. PREADY,
``key_ready_o`` and ``nv_req_o.valid`` are low, and so are ``drain_done_o`` and
``irq_o``. This holds from the cycle ``rst_ni`` falls until the synchronized reset is
released. On the host port AWREADY and ARREADY rise on the first clock edge after the
synchronized reset ends, so a request presented in the first cycle after reset is taken
one cycle later. It is then answered like any request in STOPPED. W beats follow their AW
as described under Host port, so WREADY rises for a burst once its AW has been accepted.

A reset in mid-traffic abandons every AXI transaction in flight on both ports. The host and
memory interconnects must be reset together with the engine, because AXI4 has no way to
cancel a transaction. The record port's capture logic (not its slots) must be reset with
the engine too, because the engine drives ``nv_req_o`` from flops that ``rst_ni`` clears
asynchronously, so a request withdrawn by reset is never taken. A memory write that had not received its B before the reset may or may
not have reached memory, in whole or in part. The engine never accepts such a state
silently (see Record states).

Host port
---------

Bursts and lines
~~~~~~~~~~~~~~~~

The host port is an AXI4 slave with 8-bit IDs and 48-bit addresses. It takes every legal
AXI4 burst, of any size up to the bus width: INCR and FIXED of any length, aligned or
not, and WRAP of 2, 4, 8 or 16 beats. The engine maps each beat to the 64-byte line that
holds its address, and each run of consecutive beats of one burst that fall in the same
line becomes one line request. An aligned INCR burst of full-width beats therefore gives
one line request for each line it touches (one beat a line on 512 bits, four on 128
bits). A FIXED burst gives a single line request, and a WRAP burst whose container spans
several lines can return to its first line at the end, which gives that line a second
line request.

A read beat carries, on every byte lane, the bus-aligned part of the line that holds the
beat's address. A write beat writes the bytes whose WSTRB bit is set, at the lanes of its
bus-aligned address. The engine does not check strobes against the beat's size or start
address. Within one line request a later beat's bytes replace an earlier beat's bytes.

A write line request whose strobes together cover all 64 bytes is a full-line write. Any
other write line request, including one with no strobe set, is a partial write, served by
read-modify-write. The engine reads the line, checks its tag, merges the new bytes into
the plaintext and writes the whole line under a new counter. The line stays locked
against every other request from the read to the write's completion. If the read fails
its check, the write gets SLVERR and nothing is written.

Three kinds of burst that AXI4 does not allow get SLVERR in every state and make no line
request: a burst with the reserved burst type (0b11), a burst whose beat size is wider
than the bus, and a WRAP burst whose length is not 2, 4, 8 or 16 beats or whose address
is not aligned to its beat size. Such a read returns all of its beats with poison, and
such a write has its W beats taken and dropped before its B. Neither raises a fault. An
address at or above 2^region_log2 gets DECERR instead, as for any burst. An illegal
burst is judged by its start address alone: it gets DECERR if AxADDR is at or above
2^region_log2 and SLVERR otherwise, also when its beats would run past the end of the
region.

An INCR burst that crosses a 4 KiB boundary is not allowed by AXI4 either, and the engine
does not refuse it. Its beat addresses wrap within the 4 KiB page of its start address,
because only the low 12 bits are incremented. For example, a burst of eight 64-byte beats
at 0x1F80 touches 0x1F80, 0x1FC0 and then 0x1000 to 0x1140. The beats are then split into
line requests by the rule above and each line is answered on its own. Such a burst is the
only way to exceed the write limit with one burst in the large build (see Limits and flow
control).

W beats are taken only for bursts whose AW has been accepted, in AW order. AxLOCK,
AxCACHE, AxPROT, AxQOS and the one-bit WUSER are ignored. An exclusive access is served as
a normal one and answered OKAY, never EXOKAY, which tells the host that exclusive access
is not supported. RUSER is zero.

Responses
~~~~~~~~~

R beats of one burst return in beat order, with RLAST on the last beat. The beats of one
line request are returned back to back, and bursts with different IDs may interleave at
line boundaries. Bursts with one ID return in the order of their AR handshakes, and B
responses for one ID in the order of their AW handshakes. Across IDs, responses may come
in any order.

RRESP is given per beat and is the response of the beat's line. A write burst gets one B
after every one of its lines has finished. BRESP is SLVERR if any line got SLVERR,
otherwise DECERR if any line got DECERR, otherwise OKAY. A read beat with SLVERR or DECERR
carries the poison pattern, 0xDE in every byte of the beat, whatever its size.

A write line is finished when memory has returned its B and its counter increment is in
the counter cache. At that point the write is inside the engine's persistence domain, and
the drain guarantees that it reaches the root before power is lost. The B response does
not wait for the root.

Limits and flow control
~~~~~~~~~~~~~~~~~~~~~~~

The port limits the line requests it holds, not the bursts. The read limit is 128 lines in
the large build and 32 in the small build, and the write limit is 64 and 8 lines.

A read line counts toward the read limit from the cycle it is split off its burst until
the host's handshake of its last R beat. A read burst answered with an error is split off
as one line without a line request, and that line counts in the same way.

A write line is split off its burst when its last W beat is taken, and it counts toward
the write limit from that cycle until the host's handshake of its burst's B. This holds
whatever the burst length, and whether the line finishes before or after the burst's last
W beat. The one exception keeps a long burst from waiting on itself. In a write burst that
has more lines than the write limit, a line stops counting once it is finished (memory B
returned and increment in the counter cache). The line count of a burst follows from
AWADDR, AWLEN, AWSIZE and AWBURST at the AW handshake, by the rules of Bursts and lines.
No legal INCR burst on the 512-bit bus has more than 64 lines, so in the large build only
a burst that crosses a 4 KiB boundary can have more lines than the limit. A write burst
answered with an error has no lines.

The port accepts at most 4 read bursts and at most 4 write bursts ahead of their lines.
An accepted burst counts from its AR or AW handshake until its last line has been split
off, and a write burst answered with an error until its last W beat has been taken. With
one-line bursts and the line limit reached, the port therefore accepts exactly 4 more AR
(or AW) handshakes and then holds ARREADY (or AWREADY) low.

Otherwise the port holds ARREADY and AWREADY low only while it has no room. The W beats
of an accepted burst are taken in AW order as they are offered, except in two cases.
While the write limit is reached, WREADY may be low at any beat and is always low at the
last W beat of a line. At the first W beat of a burst, WREADY is low while as many bursts
as the write limit wait for their B. A write burst with more lines than the write limit
can be an aligned INCR burst on the small build (up to 64 lines against 8), but only a
burst that crosses a 4 KiB boundary on the large build. Read data
waits in the engine until the host takes it. A long stall of RREADY or BREADY holds lines
and slows the port but never loses or reorders data.

On a counter hit, the first R beat of a line is offered at most 16 cycles after the last
memory R beat of that line, not counting cycles in which the port offers R beats of other
lines. If the line before it on the same ID has its first R beat after that memory beat,
the count starts at that R beat instead. This holds provided RREADY is high and memory's
first R beat of the line comes at least 75 cycles after its AR handshake in the large
build and at least 80 cycles in the small build. The engine starts a line's pads together
with its memory read, so with a memory that answers sooner the line can wait for its pads.

Other lines checked around the line add nothing to these 16 cycles, whether they are
reads held behind an earlier line of their ID, reads of partial writes, write completions
or refused lines. For example, in the small build the beats of a read and of a partial
write's read on other IDs interleave, and the read's last beat comes one cycle after the
other's. The read is still offered at most 16 cycles after its last memory beat. The one
exception follows a failed check. A read-side line that failed its check and meets a
failed write at the host slave gives way for a cycle, so a line behind two such failed
lines can be offered one cycle later.

We derive the premise from the longest wait of the line's pad job, term by term from the
configuration, with P AES pipelines. The memory read is queued in the cycle the AES
arbiter takes the line's five-block job into its issue queue, and its AR handshake comes
three cycles later at the earliest. From that cycle the job waits for the following.

- CMAC passes in flight. A pass leaves its pipeline after 15 cycles and re-enters it at
  once, ahead of any new block, until the hash has made its five passes. The 15 blocks in
  a pipeline when the job is taken can therefore hold it for 4 x 15 = 60 cycles. The 16
  CMAC slots of a pipeline do not raise this, because no more than 15 passes fit in it.
- Jobs ahead in the issue queue, at most four in the large build and two in the small one,
  each of at most five blocks or five passes. Jobs taken later never go ahead of a pad job,
  because each pipeline goes to the oldest job that can use it and a pad job can use any.
- On the large build the 60 cycles do not spread over the four pipelines. The queue holds
  one job more than dispatch looks at, and a pad job in that last place waits, with other
  pipelines free, while the four jobs ahead are hashes that wait for their own pipeline or
  behind an older hash of the same port. The oldest job starts at the latest in the cycle
  after the passes in flight are done. From then on the jobs ahead and the pad job share
  the four pipelines, and at most three pipeline cycles stand idle before the pad job moves
  up.
- The last pad block leaves its pipeline 15 cycles after it enters. It is written into the
  line store a cycle later, and the line can be read for its check in the cycle after.

GHASH needs no pads, because it is taken over the ciphertext. The pads are needed when
the line is read from the line store for its decryption and the tag mask. A line reaches
the store two cycles after its last memory beat, and its store read is started in that
cycle if its pads are in and no line waits. It is then offered 12 cycles after its last
memory beat in both builds, stage by stage as in the table Offer time by stage. This is
the offer time that ``top_read_latency`` measures in ``make test-top-large`` and ``make
test-top-small``. Otherwise the line waits, and waiting lines are read in arrival order,
each in the cycle its pads are in or in the cycle after the line ahead of it, whichever
is later. If every line's pads come in at most four cycles after it reaches the store,
every line is therefore read at most four cycles late and offered at most 16 cycles after
its last memory beat. A line of the small build ends three beats after its first. Key
setup, recovery and format use the pipelines only in states where the port serves no
read. During a drain, hashes and re-encryption go first at the arbiter, which delays the
pad job and the memory read alike and changes no term.

.. list-table:: Read pad wait and memory premise by term, in cycles
   :header-rows: 1
   :widths: 40 30 15 15

   * - Term
     - Rule
     - Large
     - Small
   * - CMAC passes in flight
     - 4 x 15
     - 60
     - 60
   * - Jobs ahead, the job's own blocks and idle pipeline cycles
     - (5 x jobs ahead + 5 + P - 1) / P, rounded up
     - 7
     - 15
   * - Pipeline, pad register and the line's pads flag
     - 15 + 1 + 1
     - 17
     - 17
   * - Pads in, from the job's grant
     -
     - 84
     - 92
   * - Earliest AR handshake, from the job's grant
     -
     - 3
     - 3
   * - Later beats of the line
     - beats - 1
     - 0
     - 3
   * - Pads in after the last memory beat
     - 2 + 16 - offer time
     - 6
     - 6
   * - Premise, first memory R beat after the AR handshake
     - pads in - AR - later beats - pads after the last beat
     - 75
     - 80

.. list-table:: Offer time by stage, in cycles after the last memory R beat
   :header-rows: 1
   :widths: 70 15 15

   * - Stage
     - Large
     - Small
   * - Beat register of the memory master, the beat goes into the multipliers
     - 1
     - 1
   * - Three multiplier stages
     - 3
     - 3
   * - GHASH answer register, which the line's compare stage takes
     - 1
     - 1
   * - Result register, loaded from the compare stage
     - 1
     - 1
   * - Head of the plaintext queue, with its plaintext read from RAM
     - 1
     - 1
   * - Output register of the line data path
     - 1
     - 1
   * - Reorder buffer's done flag and pick, picked segment register and beat register
     - 3
     - 3
   * - R queue
     - 1
     - 1
   * - Offer time
     - 12
     - 12

The whole line leaves the memory master two cycles after its last beat and is read from
the line store in the next cycle, so the check stage has the store's outputs, the
ciphertext, the pads and the user bits, in the cycle the GHASH answer comes. Neither path
is shared in a way that makes one line wait for another. The memory master hands on at most
one R beat a cycle, and a read beat always takes the multipliers, so every read line is
answered exactly four cycles after its last beat. At most one line completes in a cycle,
and the line store's read port takes one line a cycle in arrival order, so a line waits
there only for its own pads and for lines that arrived before it and waited for theirs.
Writes and recovery use the multipliers in cycles without a read beat.

The line data path has two output registers. One takes a read or a partial write's read
every cycle, and the host slave takes it every cycle, merging a partial write's read into
the write buffer a cycle later from its own copy, so a line that is not offered on R costs
a later read no cycle there. Write completions and refused lines leave through the other
register and never delay a read. The host slave takes one fault report and one write slot
finish a cycle, which gives the exception above for failed lines. A write completion or
refused line is offered at most two cycles after it is ready, or four when one of the
other kind is ahead of it. A line that is checked ahead of the line and then offered ahead
of it is paid for by its own R beats, which are not counted. The reorder buffer and the R
queue send a beat every cycle while RREADY is high, so they delay a line only while they
send beats of other lines. A read at the head of its ID that is checked ahead of the line
but offered after it has been passed over in the reorder buffer for at least as many
cycles of other lines' beats.

Memory port
-----------

The memory port is an AXI4 master of the bus width with 11-bit IDs, 48-bit addresses and
64 user bits on W and R. Every request is a single-line burst.

.. list-table:: Memory request attributes
   :header-rows: 1
   :widths: 25 75

   * - Field
     - Value
   * - AxADDR
     - 64-byte aligned
   * - AxBURST, AxLEN, AxSIZE
     - INCR, one line (LEN 0 and SIZE 6 on 512 bits, LEN 3 and SIZE 4 on 128 bits)
   * - WSTRB, WLAST
     - Every strobe set, WLAST on the last beat of the line
   * - AxLOCK, AxPROT
     - 0, 0b000
   * - AxCACHE
     - 0b0010, normal non-bufferable, because the B response must come from the
       persistent endpoint
   * - AxQOS
     - 2 for metadata reads, 1 for data reads and writes, 0 for metadata writes
   * - AxID[10]
     - 0 for data lines, 1 for counter blocks and tree nodes, so data and metadata use
       separate ID ranges. AxID[9:0] is given under Memory IDs
   * - WUSER
     - The line tag on a data write (first beat only on 128 bits, later beats zero),
       zero on a metadata write

Data lines keep their host byte address. Counter blocks and tree nodes lie in the
metadata window described under Metadata address map.

Memory IDs
~~~~~~~~~~

Each unit that reads through the memory port has its own range of read IDs. ARID holds the
class bit, then the unit's port number, then the unit's own tag for the read in the low
bits, and the bits between are zero. The tag is the unit's slot or row for the line, and a
unit never has two reads with one tag outstanding, so no two outstanding reads share an
ID. The engine steers each R burst to its unit by these bits alone. For example, a read of
tree level 3 for its buffer entry 5 goes out on the large build with ARID 0x435
(class 1, port 3 in ARID[7:4], tag 5 in ARID[3:0]).

.. list-table:: Read ID ranges
   :header-rows: 1
   :widths: 28 12 14 14 16 16

   * - Reader
     - ARID[10]
     - Port
     - Tag
     - Tags, large
     - Tags, small
   * - Line data path
     - 0
     - 0
     - Line slot
     - 192
     - 40
   * - Recovery, data lines
     - 0
     - 1
     - Line slot
     - 64
     - 32
   * - Re-encryption
     - 0
     - 2
     - Line of the page
     - 64
     - 64
   * - Counter cache
     - 1
     - 0
     - MSHR
     - 16
     - 4
   * - Tree level k (1 up)
     - 1
     - k
     - Buffer entry
     - 8
     - 4
   * - Recovery, counter blocks
     - 1
     - levels + 1 (10 large, 8 small)
     - Block slot
     - 4
     - 2

The port field sits right above the tag field, whose width is that of the most tags of a
port in the class. On the large build a data read has its port in ARID[9:8] and its tag in
ARID[7:0], and a metadata read its port in ARID[7:4] and its tag in ARID[3:0]. On the small
build these are ARID[7:6] and ARID[5:0], and ARID[5:2] and ARID[1:0].

Write IDs are not split by unit. A data write uses an AWID[9:0] from 0 to 63 on the large
build and from 0 to 7 on the small one, one for each write outstanding. A metadata write
uses its write table row, 0 to 15, which two writes to one address share.

The memory must store the 64 user bits with each line and return them on RUSER. The
engine reads the tag from RUSER of the first beat of a data line and ignores RUSER on later
beats and on metadata reads. The memory must send a write's B only once the write is
persistent, and may reorder responses across IDs while keeping AXI4 order within one ID.
The engine relies on no other ordering. The W beats of a line can be offered a cycle or more
before its AW, as AXI4 allows, and always in the order of the AWs.

Outside reset the engine never holds RREADY or BREADY low while RVALID or BVALID is high,
because it issues a read only when it has room for the data and takes every B at once.

The engine issues ready requests in this order of priority: metadata reads, then data
reads and writes, then metadata writes (counter persists and write-backs). A metadata
write that has waited 256 cycles goes ahead of both to keep write-backs from starving. Inside
the engine a metadata read is also taken from its unit ahead of a metadata write that waits
at the same time, until that write has waited 64 cycles.

The port itself guarantees these orderings, which a memory monitor can check:

- A data line never has a write outstanding together with any other read or write of the
  same line. Reads of one line may overlap.
- A metadata read is not issued while a write to the same address is outstanding.
- A metadata write is not issued while a read of the same address is outstanding.
- Two writes to one metadata address that are outstanding at the same time carry the same
  ID and were issued in the order they were made. A queued write may instead be replaced by
  a later write to the same address before it is issued.
- The port issues nothing while the engine is STOPPED.

A response other than OKAY (RRESP or BRESP) on a data line is a memory error. The host's
line gets SLVERR with poison, the fault log records ``FaultMemError`` and the interrupt is
raised, but the region is not locked. A data write answered with an error keeps its
counter increment, because memory may have taken the line in part. A later read of that
line then fails its tag check unless memory did take the write, gets SLVERR, and raises
``FaultDataTag``, which locks the region. FAULT_INFO keeps the ``FaultMemError`` logged
first and counts both.

A response other than OKAY on a metadata line, read or write, counts as a failed check of
that counter block or node and locks the region. For a counter persist or a write-back the
fault is ``FaultCounter`` with the block index or ``FaultNode`` with the level and node
index, and, as after any failed counter-block or node check, no record is committed from
then on until reset. A format reports its metadata write errors with address 0 instead (see
Format).

Metadata address map
--------------------

The metadata window starts at ``meta_base`` (META_BASE_LO and META_BASE_HI) and its layout
depends only on the build's largest region, whatever region size is configured. With R the
build's ``region_log2_max``, level 0 (the counter blocks) has 2^(R-12) entries and level k
has 2^(R-12-3k) nodes of 64 bytes.

- Counter block b is at ``meta_base + 64*b``.
- Level k (1 to H) starts at ``meta_base + 64 * sum(j = 0 .. k-1) 2^(R-12-3j)``, and its
  node i is at that start plus ``64*i``.

.. list-table:: Metadata offsets from meta_base
   :header-rows: 1
   :widths: 20 40 40

   * - Level
     - Large (R = 39)
     - Small (R = 33)
   * - 0 (counter blocks)
     - 0x0, 134,217,728 blocks
     - 0x0, 2,097,152 blocks
   * - 1
     - 0x2_0000_0000
     - 0x800_0000
   * - 2
     - 0x2_4000_0000
     - 0x900_0000
   * - 3
     - 0x2_4800_0000
     - 0x920_0000
   * - 4
     - 0x2_4900_0000
     - 0x924_0000
   * - 5
     - 0x2_4920_0000
     - 0x924_8000
   * - 6
     - 0x2_4924_0000
     - 0x924_9000
   * - 7
     - 0x2_4924_8000
     - 0x924_9200 (top, one node)
   * - 8
     - 0x2_4924_9000
     -
   * - 9
     - 0x2_4924_9200 (top, one node)
     -
   * - Window size
     - 0x2_4924_9240 bytes
     - 0x924_9240 bytes

``meta_base`` is 4 KiB aligned and must be at least 2^region_log2, or START is refused
with CONFIG_ERR. Software must also keep the window below 2^48 and outside any memory the
host uses. Metadata of children beyond the configured region is never read or written.
Every access in the window carries AxID[10] set, in the ID ranges given under Memory IDs,
and no data line does.

Registers
---------

The registers are 32 bits wide on APB4. The engine answers every access in its access
phase (PREADY high, no wait states) outside reset. ``paddr[1:0]``, ``pstrb`` and
``pprot`` are ignored, and every write writes the whole register. A read of CTRL returns
0 without an error. Every read or write of an address not listed, anywhere in the 4 KiB
space, answers PSLVERR, and such a read returns 0. A write to a read-only register is
ignored without an error.

.. list-table:: Register map
   :header-rows: 1
   :widths: 8 16 14 62

   * - Addr
     - Name
     - Access
     - Fields
   * - 0x000
     - ID
     - RO
     - 0x494D_4531
   * - 0x004
     - BUILD
     - RO
     - [9:0] data width, [13:10] tree levels, [17:14] AES pipelines, [21:18] multipliers
   * - 0x008
     - CTRL
     - WO, pulse
     - [0] START, [1] FORMAT, [2] SHUTDOWN
   * - 0x00C
     - STATUS
     - RO
     - [3:0] STATE, [4] DATA_KEY_LOADED, [5] TREE_KEY_LOADED, [6] KEYS_READY (H, powers,
       K1 done), [7] LOCKED, [8] DRAIN_DONE, [9] NEED_FORMAT, [10] CONFIG_ERR,
       [11] KEY_REFUSED, [12] CMD_REFUSED
   * - 0x010
     - REGION
     - RW when STOPPED
     - [5:0] region_log2 (16 .. build max), reset = build max
   * - 0x014
     - META_BASE_LO
     - RW when STOPPED
     - [31:12] address bits 31:12, [11:0] read 0
   * - 0x018
     - META_BASE_HI
     - RW when STOPPED
     - [15:0] address bits 47:32
   * - 0x01C
     - STOP_LOSS
     - RW
     - [3:0] N, 1..8, reset 4, other values ignored
   * - 0x020
     - IDLE_CYCLES
     - RW
     - [31:0] idle time in cycles before an idle commit, reset 1024
   * - 0x024
     - IRQ_STATUS
     - RW1C
     - [0] FAULT, [1] KEY_REFUSED, [2] DRAIN_DONE, [3] CMD_REFUSED
   * - 0x028
     - IRQ_ENABLE
     - RW
     - Same bits, reset 0
   * - 0x030
     - FAULT_INFO
     - RO
     - [3:0] kind (``ime_pkg::fault_kind_e``) of the first fault, [7:4] level,
       [31:16] fault count (saturating)
   * - 0x034
     - FAULT_ADDR_LO
     - RO
     - Line index (data faults) or node or block index, bits 31:0
   * - 0x038
     - FAULT_ADDR_HI
     - RO
     - Bits 39:32
   * - 0x03C
     - ROOT_LO
     - RO
     - Current on-chip root (trusted register), bits 31:0
   * - 0x040
     - ROOT_HI
     - RO
     - Bits 63:32
   * - 0x044
     - RECORD_SEQ
     - RO
     - Sequence number of the last committed record
   * - 0x048
     - GENERATION
     - RO
     - [15:0] format generation

Bits not listed read 0. Reset values are 0 except where the table gives one. BUILD reads
0x0011_2600 in the large build and 0x0004_5C80 in the small one.

Field details
~~~~~~~~~~~~~

- A write to REGION, META_BASE_LO or META_BASE_HI while the state is not STOPPED is
  ignored and sets CMD_REFUSED. A REGION value outside 16 to the build maximum, and a
  STOP_LOSS value outside 1 to 8, is ignored and leaves the register unchanged. Only the
  field is compared, and bits above it are dropped, so 0x0000_0110 written to REGION sets
  16 and 0x0000_0012 written to STOP_LOSS sets 2. An ignored value does not set
  CMD_REFUSED.
- IDLE_CYCLES takes all 32 bits. With 0 the idle commit follows as soon as no write or
  chain is live and the commit rule of Running applies.
- STATE takes the values of the engine states below. LOCKED, DATA_KEY_LOADED,
  TREE_KEY_LOADED and KEYS_READY are live status. KEYS_READY rises once both keys are
  expanded, H, its powers and K1 are derived.
- DRAIN_DONE follows ``drain_done_o``. NEED_FORMAT is set by a boot that finds no usable
  record and cleared when a format completes. CONFIG_ERR is set when START is refused for
  its configuration and cleared when a START is accepted. KEY_REFUSED and CMD_REFUSED are
  sticky until reset.
- IRQ_STATUS bits are set by their events: FAULT by any fault report (including
  ``FaultMemError``), KEY_REFUSED by a refused key, DRAIN_DONE when ``drain_done_o``
  rises, CMD_REFUSED by a refused command or register write. Writing 1 clears a bit. An
  event in the same cycle as the clear wins. ``irq_o`` is high while
  ``IRQ_STATUS & IRQ_ENABLE`` is not zero, and follows a change of either at most one
  cycle after the APB access or the event that made it.
- The fault log keeps the kind, level and address of the first fault after reset and
  counts every fault report, saturating at 0xFFFF. It is cleared only by reset. A chain
  reports one fault however many of its checks fail, and it reports its lowest failing
  level. With a wrong tree key, for example, the first fetched counter block and every
  node above it fail together, and the log shows ``FaultCounter`` at level 0 with the block
  index and a count of 1. When faults of different chains or lines are reported in the
  same cycle, all are counted and the order in which the log picks one is free.
- A request refused because of the state or a lock is not a fault. It does not count in
  FAULT_INFO and does not set IRQ_STATUS.FAULT.
- ROOT_LO and ROOT_HI show the trusted root register in entry layout (see Root), so MAC
  byte 0 is in ROOT_LO[7:0]. RECORD_SEQ and GENERATION follow the newest record read at
  boot or committed since.

Commands
~~~~~~~~

A write to CTRL with one or more bits set issues those commands. A command that is not
allowed is ignored and sets CMD_REFUSED.

.. list-table::
   :header-rows: 1
   :widths: 15 45 40

   * - Command
     - Allowed when
     - Effect
   * - START
     - STOPPED, not LOCKED, KEYS_READY
     - Configuration check, then boot. A failed check sets CONFIG_ERR and stays STOPPED
   * - FORMAT
     - STOPPED with KEYS_READY, or LOCKED in STOPPED or RUNNING, and the newest
       generation below 0xFFFF
     - Format the configured region (see Format)
   * - SHUTDOWN
     - RUNNING, not LOCKED
     - Orderly shutdown (see Orderly shutdown)

The configuration check refuses START (CONFIG_ERR and CMD_REFUSED) when ``meta_base`` is
below 2^region_log2. FORMAT runs the same check.

A write that sets several bits is judged bit by bit against the table, and each command
that is not allowed sets CMD_REFUSED. START and FORMAT are both allowed only in STOPPED
without LOCKED. START is then taken and FORMAT is dropped without setting CMD_REFUSED.

Key port
--------

The key port loads the data key (``KeyData``) and the tree key (``KeyTree``) from the
root of trust. Keys cannot be read back. A key is taken only while the engine is STOPPED.
A key transferred in any other state is dropped and sets STATUS.KEY_REFUSED and
IRQ_STATUS.KEY_REFUSED. ``key_ready_o`` is low in reset and may be low for some cycles
while a key is being expanded. A key loaded again while STOPPED replaces the earlier one.
STATUS.KEYS_READY reads 1 at most 256 cycles after the handshake of the key that
completes the pair. A replacing key clears KEYS_READY from its handshake until it has
been expanded, within the same bound, so a START before KEYS_READY is refused.
DATA_KEY_LOADED and TREE_KEY_LOADED each read 1 once that key has been expanded, within
the same 256-cycle bound, and a replacing key clears its bit until it has been expanded.

The engine cannot tell a wrong key from tampering. Started with a key other than the one
the region was written with, a clean boot locks on its first read and a recovery locks on
its first line.

Root record port
----------------

Record layout
~~~~~~~~~~~~~

The record is ``ime_pkg::root_record_t``, 256 bits, written and read whole.

.. list-table::
   :header-rows: 1
   :widths: 18 14 68

   * - Field
     - Bits
     - Content
   * - magic
     - [255:224]
     - 0x494D_4531. A slot whose magic differs holds no record
   * - seq
     - [223:192]
     - Sequence number, one more than the record before it
   * - root
     - [191:128]
     - The trusted root at commit, in entry layout
   * - state
     - [127:120]
     - ``rec_state_e``: 0x01 CLEAN, 0x02 CLOSED, 0x03 OPEN, 0x04 FORMATTING
   * - generation
     - [119:104]
     - Format generation
   * - region_log2
     - [103:96]
     - Region size the record belongs to
   * - stop_loss
     - [95:88]
     - The stop-loss interval N that recovery must use
   * - zero
     - [87:0]
     - Written as zero, ignored on read

A slot is valid when its magic matches and its state is one of the four listed. Of two
valid slots the newer is the one whose seq is ahead in 32-bit serial order (the
difference taken modulo 2^32 lies in 1 to 2^31-1), and slot 0 wins a tie. A commit writes
the slot that does not hold the newest valid record (slot 0 when neither is valid) with
seq one more than the newest (1 when neither is valid). A commit is complete when the
write has been transferred, because the port makes it durable and atomic at that point.
Reads are issued one at a time, slot 0 first and then slot 1. When both slots are valid and
slot 0 holds the newer record, slot 0 is read a third time, because the engine keeps only
one record. The engine holds a request stable until it is transferred.

Record states
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 16 42 42

   * - State
     - Committed when
     - Meaning at the next boot
   * - CLEAN
     - An orderly shutdown has written back every dirty counter block and node
     - Memory holds all metadata. Run at once with empty caches
   * - CLOSED
     - No write is live: after a drain, an idle commit, the end of a recovery or a format,
       or a lock whose chains all passed. Never after a failed counter-block or node check
       or a given-up page, except by a format
     - Counters in memory lag by less than N. Recover
   * - OPEN
     - Before the first increment while the newest record is not OPEN
     - Writes may have been in flight when power went. Lock
   * - FORMATTING
     - At the start of a format
     - The format did not finish. Format again

Before the first increment while the newest record is not OPEN, the engine commits an
OPEN record, and that increment and every later one waits until the OPEN record is
durable. An increment that arrives while a CLOSED commit is in progress waits for it and
then for the OPEN commit. A page is handed to re-encryption only by an increment that
finds its minor at the largest value, so the newest record is OPEN before a page's first
line moves. Write-backs of verified dirty counter blocks and nodes need no OPEN
record, because they carry the newest content, which recovery accepts.

After an unwarned power loss or a reset at any time after a write since the last commit,
the newest record is therefore OPEN, and the next boot locks the region with ``FaultOpenRecord``. This also covers an old
memory image restored behind the engine's back, which would otherwise be accepted with
repeated IVs. Format is the way back.

The newest record also stays OPEN after a page has been given up in re-encryption (see
Re-encryption), because from then until reset no record is committed except by a format.

The stop-loss value in a record is never below the largest lag a counter block in memory
can have. A raised N goes into the next record. A lowered N goes into a record only once
every counter block that was dirty when N was lowered has been written back. Until then
records carry the old N.

Engine operation
----------------

Engine states
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 8 18 74

   * - Value
     - State
     - Meaning
   * - 0
     - STOPPED
     - After reset. Keys and configuration registers may be written. Host requests get
       SLVERR
   * - 1
     - BOOTING
     - Reading both record slots
   * - 2
     - FORMATTING
     - Format sweep in progress
   * - 3
     - RECOVERING
     - Recovery sweep in progress
   * - 4
     - RUNNING
     - Serving the host, unless LOCKED
   * - 5
     - DRAINING
     - Power-fail drain in progress
   * - 6
     - SHUTTING_DOWN
     - Orderly shutdown in progress
   * - 7
     - HALTED
     - Drain or shutdown finished, ``drain_done_o`` high until reset

LOCKED is a separate flag. Host requests are answered SLVERR with poison unless the state
is RUNNING and LOCKED is clear. An address at or above 2^region_log2 gets DECERR in every
state. A request in STOPPED, BOOTING, FORMATTING or RECOVERING therefore gets SLVERR, or
DECERR outside the region. In DRAINING, SHUTTING_DOWN and HALTED, and in any state while
``pf_warn_ni`` is low, the host port accepts no new AR or AW.

Start and boot
~~~~~~~~~~~~~~

The start sequence after reset is:

1. Load both keys through the key port and wait for STATUS.KEYS_READY.
2. Write REGION, META_BASE_LO, META_BASE_HI, STOP_LOSS, IDLE_CYCLES and IRQ_ENABLE.
3. Write CTRL.START. The engine checks the configuration and enters BOOTING.
4. The engine reads both slots and acts on the newest valid record as the table below
   says.

.. list-table:: Boot outcome
   :header-rows: 1
   :widths: 22 48 30

   * - Newest valid record
     - Action
     - State afterwards
   * - None, or FORMATTING
     - Set NEED_FORMAT
     - STOPPED
   * - CLEAN or CLOSED with region_log2 other than REGION
     - Set CONFIG_ERR and CMD_REFUSED, change nothing
     - STOPPED
   * - CLEAN
     - Load the root register from the record. Caches start empty and fill on demand
       against that root
     - RUNNING
   * - CLOSED
     - Load the root register and recover (see Recovery)
     - RECOVERING, then RUNNING
   * - OPEN
     - Fault ``FaultOpenRecord``, LOCKED
     - STOPPED

A boot on a CLEAN record commits nothing. The record stays CLEAN until the first
increment, which commits OPEN as described under Record states.

During BOOTING a fall of ``pf_warn_ni`` does not stop the boot. The boot runs to its
end, and the row of the state it enters applies (see Power-fail drain). A boot that ends
in STOPPED therefore commits nothing, and the next START after reset boots the same
record again.

Format
~~~~~~

FORMAT initializes the configured region. The new generation is the generation of the
newest valid record plus one, or 1 when there is none. The generation is taken from the
slots, so a FORMAT that no START has preceded since reset first reads both slots as a boot
does (see Record layout), with STATE already FORMATTING. The engine may read the pair more
than once, slot 0 first each time. RECORD_SEQ and GENERATION then
show the newest valid record, as after a boot. A FORMAT after a boot uses what that boot
read and does not read the slots again.

When the newest valid record has generation 0xFFFF, the next generation would wrap to 0
and repeat IVs, so FORMAT is refused. The engine sets CMD_REFUSED in STATUS and
IRQ_STATUS and returns to STOPPED. Apart from the two slot reads of a FORMAT right after
reset, it issues nothing on the memory port or the record port. No record is committed
and no line, counter block or node is written, so the region and its newest record stay
as they were and a later START boots them as usual. LOCKED and NEED_FORMAT keep their
values. The region can be formatted again only under a new data key with both record
slots cleared.

For example, after a reset with a CLEAN record of generation 0xFFFF in slot 1, FORMAT
reads slot 0 and slot 1, shows FORMATTING while it does, and is then refused with STATE
STOPPED and GENERATION 0xFFFF. With the newest record at generation 0xFFFE the same
FORMAT goes ahead under generation 0xFFFF, and the next FORMAT is refused.

The format sequence is:

1. Commit a FORMATTING record with the new generation.
2. Write every line of the region as the encryption of 64 zero bytes under major
   ``generation << 33`` and minor 0, with its tag.
3. Write every counter block of the region with that major and all minors zero.
4. Build the tree bottom up over those blocks, write its nodes, and load the root register
   with the new root.
5. Commit a CLOSED record and clear NEED_FORMAT.

Steps 2 to 4 overlap. The lines, the counter blocks and the nodes are written in any
order, and the commit in step 5 waits until every one of those writes has its B. Each
line is written exactly once.

A format from STOPPED ends in RUNNING. A format while LOCKED waits until no write or chain
is live, formats, and ends in STOPPED with LOCKED still set, because only reset clears a
lock. The caches and buffers keep their old contents, which nothing reads before that
reset clears them. The next reset and START then boot the new region. Because the
generation only grows, a region formatted again under the same data key never repeats an
IV.

A memory error on a line write raises ``FaultMemError`` with the line index, and the
format goes on. A memory error on a counter-block or node write raises ``FaultCounter`` or
``FaultNode`` (address 0), stops the format and locks the region. The state is then
STOPPED and the FORMATTING record stays the newest.

Recovery
~~~~~~~~

Recovery runs at a boot that finds a CLOSED record. It uses the record's stop-loss value
N. For each counter block of the region the engine reads the stored block and its 64
lines. For line j with stored minor m, it computes the line's GHASH once and tries the
minors m, m+1, up to m+N (and not beyond the largest minor), each trial costing one AES
block for the tag mask. The first minor whose tag matches the line's stored tag is the
line's counter. The major is taken as stored. Several counter blocks are recovered at
once.

Each block's found counters are written back as soon as all of its lines are found, and
the tree is rebuilt bottom up over them, with zero entries beyond the region, while later
blocks are still being recovered. Blocks and nodes are written in any order. When the
last block is in, the new root must equal the record's root. The engine then loads it
into the root register and commits a CLOSED record. The commit waits until every counter
block and node that the recovery wrote has received its B, and the engine then enters
RUNNING. Recovery writes no data line.

A line that matches no trial, or whose read returns an error, raises ``FaultRecovery``
with the line index. A counter block whose read returns an error raises ``FaultCounter``
with the block index. A rebuilt root that differs raises ``FaultRoot``. Any of these stops
recovery, locks the region and leaves the state STOPPED with nothing committed. Counter
blocks already written back keep the found counters, which a later recovery finds again.
The next boot tries again and fails again until the region is formatted.

Running
~~~~~~~

In RUNNING the engine serves host reads and writes. Each write increments its line's minor
exactly once, which changes its counter block and starts an update chain that carries the
block's new hash up the tree to the root. Counter blocks are persisted every N updates:
each cached block counts its increments since it was last written to memory, and when the
count reaches N (STOP_LOSS) the block is written. The write carries the block as it
stands when the write leaves the engine, which may include increments made after the one
that triggered it. A block in memory therefore lags its lines by at most N-1 increments
once that write has its B, and by at most N before.

Update chains are limited by credits so that the drain stays within its bound. An
increment takes an update credit (64 large, 16 small, 2 formal). If the level-1 node of
its counter block is not on chip when the increment is made, it also takes a miss credit
(8 large, 4 small, 1 formal). The engine finds this out with a probe of level 1, which
pins that node until the chain has passed level 1. A credit returns when its chain ends,
at the root or where a newer chain merges or folds into its version. An increment waits
while the credit it needs is not free, and the write waits with it.

Credits alone do not bound the AES work that a drain must finish, because a counter fill
and the write that holds an increment owe AES passes too. The counter cache therefore
keeps one drain-cost counter in AES passes (a CMAC job is five passes). An increment adds
5(L+1) + 5 passes for its chain and its line, where L is the number of tree levels, and a
further 5L if it holds a miss credit. A counter fill adds 5(L+1) when its MSHR is
allocated. A chain gives its passes back when it ends, and a fill when its verified block
is in the cache. An increment, or a request that may allocate an MSHR, waits while its
passes would take the counter over its limit (4,400 large, 960 small, 60 formal). The
counter cache decides this from room registered a cycle earlier, and it takes returned
passes off the counter a cycle after the chain or fill ends. Passes given back are
therefore still counted for two cycles, and the passes of an operation that leaves the
pipeline without a chain or a fill for one. Admission can be up to two cycles late, but
the counter never passes its limit. Under lock and in a drain nothing waits for the counter, because such requests are
refused. A write that is probed once keeps its answer, and its pin, while it waits for its
counter block or its page, so it is never probed twice.

When no write or chain has been live for IDLE_CYCLES cycles and the newest record is OPEN
or the root has changed since it was committed, the engine commits a CLOSED record. A write
is live from its increment until its memory B, and a chain until it ends. This includes the
VERI chain that a counter-block miss starts. Metadata writes are live until their B, and a
re-encryption while it runs. Reads are not live, so a stream of reads does not hold the
record back. A reset or power loss at a quiet moment therefore recovers without a warning.

Re-encryption
~~~~~~~~~~~~~

An increment that finds its minor at the largest value (127, or 7 in the formal
configuration) hands the page to re-encryption and waits. One page is re-encrypted at a
time, and a page that overflows while another is in progress waits its turn. Re-encryption
takes its pads from the AES pipelines through its own class of the arbiter and its tags
from the GHASH port that recovery uses at boot.

Other pages keep flowing. A request to another page never waits for a re-encryption, and
outside a drain re-encryption wins at most one AES grant in four while another class of the
arbiter requests. A stream of reads of other pages whose rate the AES pipelines set (each
line takes five AES blocks) therefore keeps at least three quarters of its rate while a
page is re-encrypted.

From the hand-off on, no new host request enters a line of the page that has not moved
yet. Each of the 64 lines then takes its line lock as soon as no earlier request needs the
line. Earlier reads of the line must have returned and earlier writes must have finished,
except writes that wait in the counter cache for this page's increment, which have neither
read nor written the line. The line is then read, checked under its old counter (major,
minor j), re-encrypted under (major+1, 0) and written. The lines are pipelined, so reads
are issued as lines are locked and writes follow as lines pass their checks. When the
write of a line has its B, the line is marked moved and its lock is released.

A read of the page during re-encryption returns the line's current plaintext. A moved line
is read under (major+1, 0) and any other line under its counter in the block. Writes and
partial writes to the page wait until the page is done. When every line has moved, the
counter block (major+1, all minors 0) replaces the cached block, is persisted at once and
is hashed into the tree by an update chain of its own. The waiting increments then proceed
from minor 0, so the write that overflowed is stored under (major+1, 1), and its B follows
the normal rule.

.. list-table:: Re-encryption outcomes
   :header-rows: 1
   :widths: 40 60

   * - Event
     - Outcome
   * - A line fails its tag check, or memory answers its read with an error
     - ``FaultDataTag`` with the line index and a lock, for the page's first failed check
       only. The line is read once more, as is every other line of the page that fails,
       and a line that passes on its second read is moved. The page completes as under
       any other lock
   * - A line fails its check on its second read as well
     - No further line is written, the block is not committed, and the writes that wait
       for the page get SLVERR. No record is committed until reset, except by a format.
       The next boot is described below the table
   * - Memory answers the write of a line with an error
     - ``FaultMemError`` with the line index and no lock. The page completes
   * - The low 33 bits of the major are all set, so major+1 would change the format
       generation
     - ``FaultCounter`` with the block index and a lock. Nothing is read or written
   * - The region locks during re-encryption
     - The page completes and is committed, and the writes that wait for the page get
       SLVERR
   * - A counter-block or node check fails during re-encryption
     - No further line is written (a write already offered to memory completes), and the
       block is not committed, because nothing is committed after such a failure
   * - A page is handed over while the region is locked
     - Nothing is read or written, the block is not committed, and the writes that wait
       for the page get SLVERR
   * - ``pf_warn_ni`` falls
     - A page in progress completes and is committed. No page starts after it, and a
       write that waits for an overflowing page gets SLVERR

A page in progress is committed under lock too, because the lines it has moved are in
memory under (major+1, 0) and only the new block covers them. The commit persists the
block (major+1, all minors 0) and hashes it into the tree, and the lock's CLOSED record
waits until that chain has ended and every write of the page has its B. The next boot
recovers the page under its new major like any other block, so a lock during
re-encryption, for example after a bus fault that flips bits in the reads of one or
several lines, loses no acknowledged write. Each failed line costs its page one more memory
read. The re-reads go to memory ahead of the page's next lines and overlap with each other.

A page is given up when a line fails its check on its second read too, as when memory
itself holds a bad line, and after a failed counter-block or node check. Lines already
moved then stay in memory under (major+1, 0), while the counter block in memory and the
root keep the old major. From then until reset no record is committed, neither the
lock's CLOSED record nor an idle commit nor the record of a drain or an orderly shutdown. A
CLOSED record would cover the old major, so a memory that put the page's old lines back
before the next boot would pass recovery, and the page's next overflow would write
(major+1, 0) again with new plaintext. The increment that handed the page over committed
an OPEN record first, so the newest record stays OPEN, the next boot locks with
``FaultOpenRecord``, and the region must be formatted, which starts a new generation. A
FORMAT while LOCKED (see Format) still runs and commits its records under the new
generation.

With the AES pipelines to itself and a memory latency of 100 cycles, a page takes about 530
cycles in the large build and 850 in the small build from the hand-off to the end of its
last write. The drain bound allows one page whose lines pass their first check 1,024
cycles in the large build and 1,536 in the small build, with memory answering within 128
cycles.

A page is 128 five-block jobs, 640 AES blocks. The AES arbiter grants one job a cycle, and
a job takes its pipeline for one cycle a block (a CMAC job for its five passes). Outside a
drain re-encryption is one of five weighted classes and wins one grant in fifteen when
every class asks. On the small build's single pipeline even one grant in four, with the
other grants going to five-block jobs, stretches the page's AES work to 2,560 cycles. So
during a drain, from the cycle ``pf_warn_ni`` is first sampled low until reset, the arbiter
follows this rule:

- While re-encryption asks, it wins the grant, unless the last two grants both went to it.
  Then the grant goes to the class the weighted arbiter picks, which is re-encryption only
  if no other class asks.
- A CMAC pass returning from a pipeline still re-enters it ahead of every new job.

Re-encryption therefore wins at least two grants in every three while it asks, and the
other classes keep at least one grant in three. On the small build the other classes'
grants take at most 64 jobs of five pipeline cycles each while the page's 128 jobs run, so
its AES work ends within 960 cycles plus at most 64 cycles of CMAC passes already under
way. With the first read and the last write and its B at 128 cycles each, the page ends
within about 1,340 cycles of its first grant, inside its 1,536. On the large build's four
pipelines the same rule gives about 600 cycles against 1,024.

A failed line costs one memory read and one more check, and no AES work, because its pads
stay in the line store. Its re-read goes to memory ahead of the page's next lines, and the
re-reads overlap with each other and with the rest of the page, so a last line that fails
once adds one memory read and one check, about 1,480 and 750 cycles. The checks do not
overlap. Each takes the store's output stage for two GHASH jobs on the recovery port,
which host reads and writes go ahead of.

A page whose every line fails once therefore takes longer on the small build than the
1,536 cycles of a page whose lines pass. There a job takes four beats of the one
multiplier and a check about 9 cycles, so each line needs about 21 cycles for its two
checks, its write and the waits for GHASH answers, or 1,350 cycles after the first line is
ready at about 135 cycles. The last line's re-read, check, write and B add about 280
cycles, and the GHASH beats of host lines still in flight in the drain (at most 40 jobs)
up to 160, so the page ends within about 1,930 cycles. On the large build a job issues in
one cycle and a check takes about 3 cycles, so such a page is still set by its AES work
and ends within about 800 cycles. The drain bound covers both. Its term for the page is
the page's AES share of 640/P cycles, which re-reads do not change, and the rest of the
page runs beside the chain and miss terms. On the small build the page's own commit chain
(at most the longest chain, 1,008 cycles), the last writes and the record then follow
within about 3,120 cycles of the drain's start, inside the bound of 3,656.

``test-aes`` runs one page during a drain with every class asking and checks both the
share and the AES time, and ``test-reenc`` checks the page times with memory answering
within 128 cycles.

Power-fail drain
~~~~~~~~~~~~~~~~

When ``pf_warn_ni`` is sampled low in RUNNING, the engine enters DRAINING:

1. The host port accepts no new AR or AW. W beats of bursts already accepted are still
   taken.
2. Every write line that already has its increment completes and gets its normal
   response. This includes a full-line write that took its increment before all of its W
   beats arrived. The increment wins, the line is written once its last W beat is taken,
   and the drain waits for those beats. A write line still waiting for W data without an
   increment, or for a credit, a counter fill, a line hazard or a page overflow, gets
   SLVERR and never reaches memory. Its burst's B is SLVERR, even if other lines of the
   burst landed. The drain waits until the host has taken the B of every accepted write
   burst.
3. Reads are not waited for. A read in flight is answered OKAY or SLVERR, before or after
   ``drain_done_o`` rises.
4. A re-encryption in progress completes. There is at most one.
5. Every chain reaches its end, and every metadata and data write receives its B. Caches
   are not written back, because recovery makes up for them.
6. The engine commits a CLOSED record, enters HALTED and raises ``drain_done_o``. After a
   failed counter-block or node check or a given-up page it commits nothing (see below).

At the host port the drain takes effect in the first cycle of DRAINING, and the same rule
holds in HALTED until reset. From that cycle on, no write line is passed on to the counter cache for its
increment, and each write line that has not been passed on gets SLVERR at once. This
covers a line whose last W beat arrives in or after that cycle and that was not passed on
before it, a line waiting behind an earlier request to its line, and a partial write whose
read has returned but whose increment has not been asked for. A write line passed on
before that cycle completes if its counter can be incremented at once, and otherwise gets
SLVERR. A full-line write passed on and incremented before its last W beat completes when
its W beats arrive, whenever that is. Read lines are served as
usual. A read that waited behind a write that then got SLVERR returns the line as it was
before that write.

From the first rising clock edge at which ``pf_warn_ni`` is sampled low to
``drain_done_o`` high, the drain takes at most 4,096 cycles in both builds. The bound
holds when memory answers every request within 128 cycles of its address handshake and
the record port takes a write within 16 cycles of ``nv_req_o.valid``. A host that holds
back the W beats of an accepted burst, or holds BREADY low, delays ``drain_done_o`` by as
long, because a burst cannot be answered before its last W beat.

The worst case follows from the steps above. Every update credit is live, every chain
misses the tree below its single top node, every miss credit is held, one re-encryption is
in progress, memory answers in 96 to 128 cycles with ready stalls, and the record port
stalls. We derive the bound term by term from the configuration, with P AES pipelines, L
tree levels, a memory answer of 128 cycles and one level of a chain taking a hash of five
passes (about 80 cycles) and its level stages, 100 cycles a level in the large build and
110 in the small one, where rows are read a beat at a time.

- Chains run side by side, so their part is the larger of the longest chain and the hash
  work admitted. The longest chain is one fetch and L+1 hashes (the counter block and
  every level). The hash work is at most the drain-cost limit, in passes, over the P
  pipelines that chains have ahead of every class but re-encryption. The limit is set to
  the work the pipelines finish within one longest chain, so the work never sets this
  term.
- Chains queue only at the one hash job of a node, never for a buffer entry of a node that
  is already buffered, because with the buffer full an update folds into the node's newest
  version. A chain that reaches a node whose job is out waits for that job and rides the
  next one, which covers every chain that reached the node meanwhile. However many chains
  the credits let back up on one path, they therefore climb as a train of versions, one
  job a level, and not one hash per chain. The job of the version ahead starts at the
  level above when its job here returns, which is when the job of the next version starts
  here. The last chain thus waits a whole level only where it first meets a job out, and
  at each level above only for the spread of a level's time over its 80-cycle hash.
- Level-1 misses are verified in chain order through the speculative buffers, so the
  misses that the miss credits allow pass in rounds of one buffer's entries. A round is a
  fetch and a check at every level up to the first cached one, in the worst case every
  level below the top node, where each missing ancestor is fetched in turn. The miss
  credits equal the buffer entries in both builds, so there is one round.
- The one re-encryption takes its 640 AES blocks from the chains, 640/P cycles.
- The last metadata and data writes need their W beats and a memory B, with the write
  slots full.
- The commit is one record write, taken within 16 cycles, and the step into HALTED.

.. list-table:: Drain bound by term, in cycles
   :header-rows: 1
   :widths: 40 30 15 15

   * - Term
     - Rule
     - Large
     - Small
   * - Longest chain
     - 128 + (L+1) per level
     - 1,128
     - 1,008
   * - Hash work admitted
     - limit / P
     - 1,100
     - 960
   * - Chains, the larger of the two
     -
     - 1,128
     - 1,008
   * - Waits for the job out on a chain's node
     - level + (L-1) x (level - 80)
     - 260
     - 290
   * - Level-1 misses
     - rounds x ((L-1) x (128 + level) + level)
     - 1,924
     - 1,538
   * - Re-encryption share
     - 640 / P
     - 160
     - 640
   * - Writes and their B
     - 128 + write slots x beats a line
     - 192
     - 160
   * - Commit
     - 16 + 4
     - 20
     - 20
   * - Bound
     -
     - 3,684
     - 3,656

Both figures are under 3,900 cycles. With the 16 miss credits of the earlier large
configuration the misses would take two rounds and the bound would be 5,608, which is why
the large build has 8. The specification's limit of 4,096 cycles stands for the small
build, and its derived bound is 3,656.

In the other states a falling ``pf_warn_ni`` ends as follows, within the same bound:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - State
     - Outcome
   * - STOPPED
     - Commit nothing, HALTED once the host has taken the B of every accepted write burst
   * - BOOTING
     - The boot runs to its end, and the row of the state it enters applies
   * - FORMATTING, RECOVERING
     - Stop the sweep, wait for outstanding writes, commit nothing, HALTED. The next boot
       formats or recovers again
   * - RUNNING and LOCKED
     - Wait for outstanding memory writes. If no counter-block or node check has
       failed and no page was given up, a page in re-encryption completes and is
       committed, the live chains also end and the drain commits CLOSED, which may follow
       the lock's own CLOSED record. Otherwise nothing is committed. HALTED
   * - SHUTTING_DOWN
     - The shutdown becomes a drain. Write-backs stop, and the drain commits CLOSED, or
       after a lock ends as in RUNNING and LOCKED
   * - DRAINING, HALTED
     - No change

Once the drain has started it does not depend on ``pf_warn_ni`` any more. The engine
stays in HALTED until reset, even if ``pf_warn_ni`` rises again.

While ``pf_warn_ni`` is low the host port takes no AW or AR in any state. From the first
cycle of DRAINING the counter cache refuses every write line that waits for a credit, a
counter fill or a page overflow, and such a line takes no increment and starts no chain.
A read whose counter block is not cached, or is still being fetched, gets SLVERR, which
step 3 allows. No page starts a re-encryption once ``pf_warn_ni`` has fallen. From the
cycle ``pf_warn_ni`` is first sampled low, chain hashes and re-encryption win the AES
arbiter ahead of every other class, and the counter cache's sweep and the flush sweep of
every tree level stop, so a shutdown's write-backs stop. A write-back already issued
still lands.

After a failed counter-block, node or root check nothing is released any more, so a chain
waiting for a buffer entry never ends. The drain then waits only for the memory B of every
write that has its increment and of every metadata write already issued, and for the
host's B responses. It commits nothing, raises ``drain_done_o`` and stays HALTED until
reset. A drain after a given-up page waits for the same writes and commits nothing
either.

In FORMATTING and RECOVERING the sweep issues no new request after the first clock edge
at which ``pf_warn_ni`` is sampled low. The halt is registered, so a request may still be
issued in the cycle that this edge ends. The engine waits until the sweep's outstanding
requests are answered, no memory write is outstanding and the host has taken the B of
every accepted write burst, then enters HALTED without a commit. A FORMATTING or CLOSED
commit that has already been offered to the record port is completed first, which leaves
the newest record FORMATTING after an interrupted format and CLOSED after a finished one.

Orderly shutdown
~~~~~~~~~~~~~~~~

SHUTDOWN stops the host port like a drain and lets every live write and chain finish. The
lines of an accepted burst whose W beats arrive in the shutdown are still written, and the
engine waits until the host has taken the B of every accepted write burst. Reads already
accepted are answered as usual, and the write-backs wait while a read is outstanding at
the memory port. The engine then writes back every dirty counter block and tree node,
commits a CLEAN record, enters HALTED and raises ``drain_done_o``. The shutdown has no
cycle bound.

A lock during a shutdown ends it as a lock does, and the write-backs stop. After a failed
counter-block or node check, a memory error on a counter block or node, or a given-up page,
nothing is committed. The engine enters HALTED and raises ``drain_done_o`` once every write that has
its increment and every metadata write already issued has its memory B and the host has
taken the B of every accepted write burst. After any other lock the engine commits the
lock's CLOSED record instead of CLEAN once the live chains and writes have ended, and then
enters HALTED and raises ``drain_done_o``. A CLEAN record that has already been asked for
is completed. A falling ``pf_warn_ni`` during the shutdown, before or after the lock, turns
it into a drain (see Power-fail drain).

Lock
~~~~

A failed check locks the region (see Faults). From the lock on:

- New host requests get SLVERR with poison. A line already past its check (read) or
  already incremented (write) may still complete with OKAY. Every other line in flight
  gets SLVERR, and a write that gets SLVERR never reaches memory.
- The chains of writes that were already incremented run to their end, and their writes
  receive their B.
- A page in re-encryption completes and is committed, unless a counter-block or node
  check failed or the page is given up (see Re-encryption).
- If every chain passed and no page was given up, a CLOSED record is committed once the
  live chains and writes have ended, whatever IDLE_CYCLES holds. If a counter-block or
  node check failed, the chains behind it cannot pass and nothing is committed. After a
  given-up page nothing is committed either. The newest record then stays as it was,
  which is OPEN if any write was incremented since the last commit, and always after a
  given-up page, and the next boot locks again. A CLOSED record left in place leads to a
  recovery, which rebuilds the tree from the counters and the lines.

The lock holds until reset. After a lock caused by a data tag, the CLOSED record leads the
next boot into recovery, which reads every line. A line that is still bad in memory then
fails recovery and locks the region again. A transient fault on the bus does not. A line
of a moving page that fails both its reads gives the page up, and the next boot locks on
the OPEN record instead.

Crypto formats
--------------

Counter block
~~~~~~~~~~~~~

A counter block (``ime_pkg::ctr_block_t``) is a 512-bit vector: 15 zero bits at
[511:497], the 49-bit major at [496:448], and 64 seven-bit minors, minor j at
[7j+6:7j]. Minor j belongs to line j of the page. After a format the major is
``generation << 33``. Its top 16 bits [48:33] hold the generation, and the low 33 bits
count re-encryptions of the page. A page whose low 33 bits are all set is never
re-encrypted (see Re-encryption). In the formal configuration minors are 3 bits wide and are
zero-extended to 7 bits wherever they enter an IV.

Line encryption
~~~~~~~~~~~~~~~

A line is encrypted with AES-256-GCM under the data key, with no AAD and a 96-bit IV
(``ime_pkg::iv_t``): the 12 bytes of the big-endian integer {line index (40 bits), major
(49 bits), minor (7 bits)}. The GCM counter blocks are J_i = IV followed by i as a 32-bit
big-endian integer. The tag mask is E_data(J_1), the four pads are P_1 to P_4 =
E_data(J_2) to E_data(J_5), and ciphertext block b (bytes 16b to 16b+15) is plaintext
block b xor P_(b+1). This is exactly AES-256-GCM with that IV.

GHASH and tag
~~~~~~~~~~~~~

H = E_data(0^128). With C1 to C4 the ciphertext blocks and
L = 0x0000_0000_0000_0000_0000_0000_0000_0200 (len(A) = 0, len(C) = 512 bits), the hash is

    S = C1*H^5 + C2*H^4 + C3*H^3 + C4*H^2 + L*H

in GCM's GF(2^128), where the top bit of byte 0 is the coefficient of x^0 and the field
polynomial is x^128 + x^7 + x^2 + x + 1. H^2 to H^5 and L*H are computed once after the
data key is loaded. A line then costs four multiplies and five AES blocks. The full tag is
T = S xor E_data(J_1). The line tag is T's first 8 bytes, and the memory's user bits
carry tag byte i in bits [8i+7:8i] (``ime_pkg::mac_entry(T)``).

Tree entries
~~~~~~~~~~~~

Level 0 is the counter blocks and levels 1 to H are tree nodes. A node (``tree_node_t``)
holds eight 64-bit entries, entry j in bytes 8j to 8j+7. Entry j of node i at level k
covers the child at level k-1 with index 8i+j. Block b sits in level-1 node b >> 3 at
offset b & 7, and its path node at level k is b >> 3k.

An entry is AES-256-CMAC (NIST SP 800-38B) under the tree key over an 80-byte message:
a 16-byte header followed by the child's 64 bytes in memory order. The header
(``cmac_header_t``) is byte 0 = the child's level, bytes 1 to 7 = zero, and bytes 8 to 15
= the child's index as a big-endian 64-bit integer. The message is five whole blocks, so
the last block is xored with the subkey K1 derived from E_tree(0^128) as the standard
says, and a hash takes five chained AES passes. The entry is the first 8 bytes of the
MAC, stored with MAC byte 0 at the lowest address.

Root
~~~~

The root is the entry for the single level-H node: the CMAC over the header {level H,
index 0} and that node, truncated as above. It is held on chip in entry layout, as a
64-bit value with MAC byte 0 in bits [7:0], and the record and ROOT_LO and ROOT_HI use
the same layout.

Children beyond the region
~~~~~~~~~~~~~~~~~~~~~~~~~~

The tree always has the full height of the build. Entries for children beyond the
configured region are zero, such children are never stored, and the zero entries are
covered by their parent's hash like any other entry.

Worked examples
~~~~~~~~~~~~~~~

The values below were computed with Python's ``cryptography`` package (AES in ECB mode,
AESGCM and CMAC). The GHASH powers and the power form of S were computed with a
bitwise GF(2^128) multiply and checked against the package's GCM tag, and the five-pass
CMAC with K1 was checked against the package's CMAC. The keys are::

    data key  000102030405060708090a0b0c0d0e0f101112131415161718191a1b1c1d1e1f
    tree key  202122232425262728292a2b2c2d2e2f303132333435363738393a3b3c3d3e3f

GHASH constants for this data key::

    H     f29000b62a499fd0a9f39a6add2e7780
    H^2   45fad2d9766bac97c296ea45e74b9700
    H^3   9e19b35ce98f7ccaad7892351143faa8
    H^4   f96c583a25b78af9394dc426fe11562a
    H^5   4cdc4eb2786eaa02154b80125024bf81
    L     00000000000000000000000000000200
    L*H   70830766ae93cdd8955bc74522353fca

Line at host address 0x12_3440 (line index 0x48D1), generation 1 after five
re-encryptions (major 0x2_0000_0005), minor 3, plaintext bytes 0x00 to 0x3F::

    IV    00000048d1 00010000000283        {line 0x48d1, major, minor} as 12 bytes
    J_1   00000048d100010000000283 00000001   E_data: 1db5cd52e68b8a08b3f309ef42b82152
    J_2   ...                      00000002   E_data: 75dab4f939d3b8108395d8ffb3d643d2
    J_3   ...                      00000003   E_data: d6b7316b30ce338c95a0f02e471e6edb
    J_4   ...                      00000004   E_data: bf870462e1d8c41bdddd9ff6f5c8e65e
    J_5   ...                      00000005   E_data: 02cef39709a52e1f4c8bc3456d767472

    plaintext   000102030405060708090a0b0c0d0e0f 101112131415161718191a1b1c1d1e1f
                202122232425262728292a2b2c2d2e2f 303132333435363738393a3b3c3d3e3f
    ciphertext  75dbb6fa3dd6be178b9cd2f4bfdb4ddd c6a6237824db259b8db9ea355b0370c4
                9fa62641c5fde23cf5f4b5ddd9e5c871 32ffc1a43d90182874b2f97e514b4a4d
    ciphertext as [511:0]
                4d4a4b517ef9b2742818903da4c1ff3271c8e5d9ddb5f4f53ce2fdc54126a69f
                c470035b35eab98d9b25db247823a6c6dd4ddbbff4d29c8b17bed63dfab6db75
    S           4cb980d7b9818d500da5a06ae3c0d173
    T           510c4d855f0a0758be56a985a178f021
    line tag    510c4d855f0a0758                 (T bytes 0 to 7)
    xUSER[63:0] 58070a5f854d0c51                 (tag byte 0 in bits 7:0)

A formatted line, line index 0 under generation 1 (major 0x2_0000_0000, minor 0),
plaintext all zero::

    IV          000000000000010000000000
    ciphertext  f88f606fae3f7ba21aebf2817903cbe5 e72f343bb62c5ba029b926caaec664a2
                cb5440cc4008b3c667f41eddffeab228 7ebe246062cf0af38e14ef82bb59c61a
    line tag    ef3ff869f32d5a04, xUSER[63:0] 045a2df369f83fef

The counter block of the line above (block 0x123, line offset 17) with major
0x2_0000_0005, minor[0] = 1, minor[17] = 3, minor[63] = 127 and every other minor 0::

    bytes       01000000000000000000000000008001 00000000000000000000000000000000
                00000000000000000000000000000000 00000000000000fe0500000002000000
    as [511:0]  0000000200000005fe000000000000000000000000000000000000000000000000
                00000000000000000000000000000001800000000000000000000000000001

The CMAC of that block, level 0, index 0x123, under the tree key::

    E_tree(0)   f34744ebcd337f209c19e3ac13d82dec
    K1          e68e89d79a66fe413833c75827b05b5f
    header      00000000000000000000000000000123
    message     header || the 64 block bytes above (80 bytes, 5 AES blocks)
    MAC         f05cdda302b5d9391b72c84d045f292b
    entry       f05cdda302b5d939, as [63:0] 39d9b502a3dd5cf0
    placed in   level-1 node 0x24, offset 3, node bytes 24 to 31

A freshly formatted 64 KiB region (region_log2 = 16, 16 counter blocks, generation 1)
shows the zero entries beyond the region. Level 1 has two full nodes, level-2 node 0 has
entries 0 and 1 and zeros after them, and every node above has entry 0 only. The levels
up to 3 are the same in both builds::

    level-1 node 0  d3cdf50f2fc9058f4faf3b8835acb84b f9cee639c6e3e5d9a91eee43522c8092
                    4a2b652be66cadedd37dc52413128495 e853178c9d0187633f78fe246b4369a0
    level-2 node 0  239eb79621b65c03022e9afc271d3ca7 00000000000000000000000000000000
                    00000000000000000000000000000000 00000000000000000000000000000000
    level-3 node 0  eed8d5445d8c4ae30000000000000000 00000000000000000000000000000000
                    00000000000000000000000000000000 00000000000000000000000000000000

    small build, H = 7
    level-7 node 0  31e7f9db025255de0000000000000000 (rest zero)
    root header     07000000000000000000000000000000
    root            e49b5971dd9f7c9e, as [63:0] 9e7c9fdd71599be4

    large build, H = 9
    level-9 node 0  ef336ae079123adc0000000000000000 (rest zero)
    root header     09000000000000000000000000000000
    root            fe7c68ac1deca4b5, as [63:0] b5a4ec1dac687cfe

The CLOSED record at the end of that format in the small build, the second record on
blank slots (seq 2, slot 1), with N = 4::

    data[255:0]  494d4531 00000002 9e7c9fdd71599be4 02 0001 10 04 0000...0000
                 magic    seq      root             st gen  rg N  zero (88 bits)

Ordering
--------

A line request takes effect at one point between its address handshake and its
response, and a line is never seen half written. The table settles every place where
requests meet.

.. list-table::
   :header-rows: 1
   :widths: 18 30 52

   * - Scope
     - Requests that meet
     - Outcome
   * - One line
     - Two reads
     - Both return the line's content and may overlap
   * - One line
     - Two writes, any IDs
     - Applied in the order of their AW handshakes, the later one's bytes win
   * - One line
     - A read and a write that overlap in time
     - The order is free. The read returns the whole line either before or after the
       write
   * - One line
     - A read whose AR follows a write's B
     - The read returns that write's data or a later write's
   * - One line
     - A write whose AW follows the last R beat of a read
     - The read does not see the write
   * - One line
     - A partial write and any other request
     - The partial write holds the line from its read to its completion, so it is atomic
   * - One line
     - Re-encryption and waiting requests
     - Re-encryption takes the line lock ahead of requests that wait for the page's
       increment. Reads return the current plaintext
   * - One counter block
     - Writes to lines of one block
     - Increments apply in the order the line requests reach the counter cache, each
       minor is raised exactly once per write, and successive writes of one line use
       strictly increasing (major, minor)
   * - One counter block
     - A miss and further requests to the block
     - One fetch and one verification. The waiting requests then proceed in arrival
       order, and increments apply after the fill
   * - One counter block
     - An increment and the block's hash
     - The block's newest hash always covers its newest content
   * - One counter block
     - An eviction and a refetch
     - The refetch waits for the write-back's B. A block whose newest hash is not yet
       applied at level 1 is pinned and not evicted
   * - One node
     - Chains through the node
     - At most one hash of the node is in flight. Buffer appends, releases and parent
       updates follow chain order, and each chain sees exactly the versions that older
       chains made
   * - One node
     - A speculative update and an unhashed buffer entry
     - The update merges into the newest buffer entry of that node, which takes the
       newer chain's seq (see Metadata chains)
   * - One metadata address
     - A read and an earlier write
     - The read waits until the write has its B
   * - One metadata address
     - A write and an earlier read
     - The write waits until the read has its data, so the read returns the content from
       before the write
   * - One metadata address
     - Two writes
     - They keep their order on one ID, or the later replaces the queued one
   * - Root
     - Updates from level H
     - The root register and root buffer take updates in chain order. ROOT_LO and
       ROOT_HI show the trusted register
   * - Record port
     - Commits and increments
     - Commits are serialized. The first increment while the newest record is not OPEN
       waits for an OPEN commit, and an increment during a CLOSED commit waits for both

Metadata chains
---------------

This section gives the rules of the metadata path that the proofs and the protocol models
check. They are internal but fix every outcome above.

- Level 0 (the counter cache) starts every chain and gives it a sequence number of 10
  bits that wraps (``ime_pkg::seq_le`` orders them). A counter miss starts a VERI chain
  and a write's increment starts an UPD chain. Chain messages carry (op, speculative,
  child fetched, index, entry) from level k to k+1, and ime_root is level H+1.
- Level 0 starts a chain only while its seq stays within the verifier's window of live
  chains (128 large, 32 small) above the oldest chain not yet released. A chain that ends
  at a merge or fold level gives its credits back before it passes, so the credits alone
  do not keep the started chains inside that window.
- Each level takes messages, allocates buffer entries, issues fetches and emits upward in
  seq order. It looks for its node first in its speculative buffer (newest version), then
  in its cache, and otherwise fetches it.
- A level that fetched its node sends the node's hash (a check record). A level that
  receives a message with child fetched sends the entry for that child from its node
  before this chain's update (an expect record). ime_root supplies the expect record for a
  fetched level-H node from the newest root buffer entry, or from the root register.
- A VERI chain ends at the first level where its node is cached (a trusted end) or
  buffered (an untrusted end). An UPD chain ends at the root. The level where a chain
  ends sends an end record.
- An UPD applied to a node that hit in the cache by a chain that is not speculative
  updates the cache line and marks it dirty. Otherwise the new version is appended to the
  buffer and the chain is speculative from there up.
- A level that takes a message with child fetched announces the pair it owes (a due
  record) to ime_pverify in that step, before the chain can end above it, and ime_root does
  this for level H. A chain passes when its end record is in and every announced pair has
  a check and an expect that are equal. A mismatch in any pair locks at once. Chains pass
  strictly in seq order. On a pass, every buffer pops each
  head entry whose seq is older than or equal to the passed seq. A popped entry fills the
  cache, clean after a VERI and dirty after an UPD, and a full set writes the entry to
  memory instead, because a release never waits for a way.
- A VERI chain with a trusted end may fill its counter MSHR as soon as its own checks
  match, before older chains pass. Buffer pops stay in order.
- Merging: at most one hash job per node is in flight. A speculative update merges into
  the newest buffer entry of that node if that entry's hash job has not been submitted,
  and the entry takes the newer seq. If the job has been submitted, the update takes a new
  entry, a copy of that version, while the buffer has a free entry. With the buffer full it
  folds into that version instead: its entry is written into the version's row, the entry
  takes the newer seq, and the chain takes the node's next job. No chain therefore waits
  for an entry at a node that is already buffered. When the job returns, the level forwards
  the hash and, if the node has changed since, submits one job on the newest version for
  the newest chain. An older chain still waiting for its job when a newer one merges or
  folds into its version ends at the merge level with an end record, except
  when it fetched the node at that level. Then it continues upward as VERI with child
  fetched set, ahead of the newer update, and ends where a VERI would, so the fetched
  node is still checked. A speculative update may also merge into a VERI fill entry and
  into an entry whose fetch is pending. Merged values then wait beside the pending entry
  and are laid over the fetched data, and the check hashes the data as fetched. A hash job
  takes the newest version in the cycle the hash port grants it, and from then on that
  version takes updates only as folds.
- A cache line is pinned while a chain that updated its node has been taken in by the
  level and not yet emitted upward, and while the level's intake step works on that node.
- A probe of level 1 that finds the node on chip pins it there. The UPD chain of the
  probed write gives the pin back with its message, and level 1 releases it when it takes
  that message in. A write refused under lock or in a drain never starts its chain, so
  its pin stays until reset. Neither state is followed by a write-back, so the pin is
  harmless there.
- Within a level, data read from a RAM for an intake decision is used only if the line was
  not written since the read. The hash port is not granted to the node the intake step
  changes in that cycle. A fetch response and a release in the cycle of an intake step see
  that step's merge.
- ime_root writes an update that is not speculative into the root register and gives a
  speculative one a root buffer entry, waiting while that buffer is full. A VERI that ends
  at the root is trusted while the root buffer is empty. Only a chain that started as VERI
  at level 0 gets the early counter fill.
- A failed check releases nothing, records the fault and locks the region.

Each tree level has its own set-associative node cache. Node i of level k goes to set
i mod S(k), where S(k) is the level's lines divided by its ways (``node_lines`` and
``node_ways`` of the configuration), so nodes whose indices differ by a multiple of S(k)
compete for the same ways. A level with one set is fully associative.

.. list-table:: Node cache sets and ways per level
   :header-rows: 1
   :widths: 16 42 42

   * - Level
     - Large (sets x ways)
     - Small (sets x ways)
   * - 1
     - 256 x 8
     - 64 x 4
   * - 2
     - 128 x 8
     - 32 x 4
   * - 3
     - 64 x 8
     - 16 x 4
   * - 4
     - 32 x 8
     - 8 x 4
   * - 5
     - 16 x 8
     - 4 x 4
   * - 6
     - 8 x 8
     - 1 x 8
   * - 7
     - 8 x 8
     - 1 x 1 (top)
   * - 8
     - 1 x 8
     -
   * - 9
     - 1 x 1 (top)
     -

For example, in the small build level-1 nodes 5, 69 and 133 share set 5, so five
level-1 nodes 64 apart are enough to evict one of them.

Faults and errors
-----------------

.. list-table:: Host responses
   :header-rows: 1
   :widths: 45 55

   * - Condition
     - Response
   * - Line address at or above 2^region_log2, in any state
     - DECERR, poison on reads, no memory access, no fault, no lock
   * - State other than RUNNING, or LOCKED
     - SLVERR, poison on reads, no memory access
   * - Reserved burst type, beat wider than the bus, or WRAP of another length or
       unaligned
     - SLVERR, poison on reads, no memory access, no fault
   * - Tag, counter-block or node check failed for the line
     - SLVERR, poison, fault, lock
   * - Memory error on the line
     - SLVERR, poison, ``FaultMemError``, no lock
   * - Write line cut by a drain or a lock before its increment
     - SLVERR, not written
   * - Otherwise
     - OKAY

.. list-table:: Fault kinds (``ime_pkg::fault_kind_e``)
   :header-rows: 1
   :widths: 6 20 38 14 14 8

   * - Kind
     - Name
     - Raised when
     - Level
     - Address
     - Locks
   * - 1
     - ``FaultDataTag``
     - A line's tag differs on a read, a partial write's read or a re-encryption read, or
       memory answers a re-encryption read with an error
     - 0
     - Line index
     - Yes
   * - 2
     - ``FaultCounter``
     - A fetched counter block's hash differs from its level-1 entry, memory answers an
       error on a counter block, or a page overflows whose major has its low 33 bits set
     - 0
     - Block index
     - Yes
   * - 3
     - ``FaultNode``
     - A fetched level-k node's hash differs from its parent entry (the root for level H),
       or memory answers an error on a node
     - k
     - Node index
     - Yes
   * - 4
     - ``FaultRoot``
     - The root rebuilt by recovery differs from the record
     - H+1
     - 0
     - Yes
   * - 5
     - ``FaultRecovery``
     - A line matches no trial minor during recovery
     - 0
     - Line index
     - Yes
   * - 6
     - ``FaultMemError``
     - A data line gets RRESP or BRESP other than OKAY
     - 0
     - Line index
     - No
   * - 7
     - ``FaultOpenRecord``
     - Boot finds an OPEN record
     - 0
     - 0
     - Yes

Every fault report sets IRQ_STATUS.FAULT and counts in FAULT_INFO. A locking fault sets
LOCKED until reset. The fault is logged, LOCKED and IRQ_STATUS.FAULT are set and
``irq_o`` is high (if enabled) no later than the first response beat that carries the
failed request's SLVERR. Every request whose AR or AW handshake comes after that beat is
refused. A key written outside STOPPED sets KEY_REFUSED, and a command or
configuration write that is not allowed sets CMD_REFUSED, each with its interrupt bit.
Neither is a fault.

Performance
-----------

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - Measurement
     - Build
     - Limit
   * - Sequential 64-byte reads, warm counter cache, memory latency 100 cycles
     - Large
     - At least 0.75 lines a cycle
   * - Random full-line writes, region configured at 512 GiB, window 64 MiB (the largest
       power of two whose tree nodes fit every level's cache), after one warming pass
     - Large
     - At least 0.07 lines a cycle. The counter cache is not warmed beyond the one pass
   * - Last memory R beat of a line to its first host R beat, counter hit, with the
       premises of Limits and flow control
     - Both
     - At most 16 cycles
   * - Power-fail drain, ``pf_warn_ni`` low to ``drain_done_o`` high
     - Both
     - At most 4,096 cycles

Random writes over a 16 MiB window and uniform random writes over the whole 512 GiB are
reported beside the write figure and replace nothing.
