.. =============================================================================
.. interface.rst : Opuwo-DBA interface specification
.. =============================================================================

###################################
Opuwo-DBA Interface Specification
###################################

=====================
1. Design overview
=====================

Opuwo-DBA sorts, partitions and joins columnar tables held in host memory. Host
software writes 64-byte command packets into ring queues in host memory and
rings a doorbell register. The block fetches each packet, reads the job
descriptor that the packet points to and expands the command into passes. Each
pass streams table columns through the key normalizer and the filter into the
sort, partition or join engines, and the results are written back to memory.
When every result write of a job has been acknowledged, the block writes a
64-byte completion record that software or a barrier packet can wait on.

The block has 64 command queues, at most 16 jobs in flight, one AXI4 master port
of 512 bits to memory, one AXI4-Lite slave port for registers, one interrupt
output and one clock. A 2 MiB scratchpad inside the block holds sorted runs,
partition staging areas and hash tables. It is not visible to software except
through the ECC counters.

Three commands are provided:

* SORT produces the table's normalized keys with their row IDs in ascending
  key order, stable by input position.
* PARTITION groups the records of a table into up to 1,024 partitions by the
  top bits of the key or of a fixed hash of the key.
* JOIN produces the pairs of matching rows of a build table and a probe table,
  for inner, left outer, right outer, semi and anti joins.

A RESUME command continues a job that stopped because its output region was
full. BARRIER_AND and BARRIER_OR packets make a queue wait on completion
signals of other packets.

All multi-byte fields in memory are little-endian, and byte 0 of a 64-byte beat
is bits [7:0] of the AXI data bus. Addresses are byte addresses. The
configuration given throughout is the default configuration (``OpwDefaultCfg``).
The layout configuration (``OpwLayoutCfg``) differs only in the scratchpad size
of 256 KiB.

=====================
2. Ports
=====================

The top level is ``opw_top`` with the parameter ``Cfg`` of type ``opw_cfg_t``.
Its ports are listed in the table below. The AXI4 signals not listed (lock,
cache, protection, QoS, region, WID and R or B user) are not present, and the
memory system must treat every transaction as a normal, non-exclusive access.

=====================  =====  =====  ===================================================
Port                   Dir    Width  Description
=====================  =====  =====  ===================================================
``clk_i``              in     1      Clock, 533 MHz
``rst_ni``             in     1      Reset, active low, asynchronous assertion
``s_axil_awaddr``      in     16     Register write address
``s_axil_awvalid``     in     1      Write address valid
``s_axil_awready``     out    1      Write address ready
``s_axil_wdata``       in     32     Register write data
``s_axil_wstrb``       in     4      Write strobes (ignored, see section 4.4)
``s_axil_wvalid``      in     1      Write data valid
``s_axil_wready``      out    1      Write data ready
``s_axil_bresp``       out    2      Write response, OKAY or SLVERR
``s_axil_bvalid``      out    1      Write response valid
``s_axil_bready``      in     1      Write response ready
``s_axil_araddr``      in     16     Register read address
``s_axil_arvalid``     in     1      Read address valid
``s_axil_arready``     out    1      Read address ready
``s_axil_rdata``       out    32     Register read data
``s_axil_rresp``       out    2      Read response, OKAY or SLVERR
``s_axil_rvalid``      out    1      Read data valid
``s_axil_rready``      in     1      Read data ready
``m_axi_awid``         out    6      Write ID
``m_axi_awaddr``       out    64     Write address, 64-byte aligned
``m_axi_awlen``        out    8      Burst length minus one, 0 to 15
``m_axi_awsize``       out    3      Always 6 (64 bytes)
``m_axi_awburst``      out    2      Always INCR
``m_axi_awuser``       out    20     PASID of the transaction
``m_axi_awvalid``      out    1      Write address valid
``m_axi_awready``      in     1      Write address ready
``m_axi_wdata``        out    512    Write data
``m_axi_wstrb``        out    64     Write byte strobes
``m_axi_wlast``        out    1      Last beat of a write burst
``m_axi_wvalid``       out    1      Write data valid
``m_axi_wready``       in     1      Write data ready
``m_axi_bid``          in     6      Write response ID
``m_axi_bresp``        in     2      Write response
``m_axi_bvalid``       in     1      Write response valid
``m_axi_bready``       out    1      Write response ready
``m_axi_arid``         out    6      Read ID (section 16.2)
``m_axi_araddr``       out    64     Read address, 64-byte aligned
``m_axi_arlen``        out    8      Burst length minus one, 0 to 15
``m_axi_arsize``       out    3      Always 6 (64 bytes)
``m_axi_arburst``      out    2      Always INCR
``m_axi_aruser``       out    20     PASID of the transaction
``m_axi_arvalid``      out    1      Read address valid
``m_axi_arready``      in     1      Read address ready
``m_axi_rid``          in     6      Read data ID
``m_axi_rdata``        in     512    Read data
``m_axi_rresp``        in     2      Read response
``m_axi_rlast``        in     1      Last beat of a read burst
``m_axi_rvalid``       in     1      Read data valid
``m_axi_rready``       out    1      Read data ready
``irq_o``              out    1      Interrupt, active high, level
=====================  =====  =====  ===================================================

=====================
3. Clocking and reset
=====================

3.1 Clock
---------

Every port and every flop of the block is in the one clock domain of ``clk_i``.
The target frequency is 533 MHz (period 1876 ps) on ASAP7. All inputs are
sampled and all outputs change on the rising edge.

3.2 Reset
---------

``rst_ni`` is asserted asynchronously and released synchronously through a
two-flop synchronizer inside the block. The synchronized reset reaches the
flops of every unit through a reset pipeline of two more flops in that unit.
Each pipeline is asserted as soon as ``rst_ni`` is low and released through
the same number of stages, so the whole block leaves reset on the fourth
rising edge of ``clk_i`` after ``rst_ni`` rises, in the same cycle in every
unit. While ``rst_ni`` is low, and until the release reaches the logic, every
valid and ready output of both AXI ports is low and ``irq_o`` is low, so no
port accepts or issues a transfer while the logic behind it is in reset.

A reset has the following effects:

* Every register returns to its reset value (section 4), so every queue is
  disabled and every queue index and HELD count is 0.
* The job table, the packet buffers and every waiting barrier are emptied. Jobs
  in flight end without a completion record.
* Every outstanding AXI4 transaction is dropped. The memory system is reset
  together with the block, so no response from before the reset arrives after
  it.
* An AXI4-Lite transfer in progress is dropped without a response, and the
  host side of that port must be reset with the block.
* The error log, the interrupt status and every counter are cleared.

Memory contents are not changed by a reset. Beats of a write burst that the
memory accepted before the reset may have been written, so the output region,
the scratch region and any slot header of a job in flight are undefined
afterwards.

An AXI4-Lite transfer presented in the first cycle after ``rst_ni`` rises is
held by the master until the slave accepts it. The slave accepts it no earlier
than the fifth rising edge of ``clk_i`` after the release and no later than
eight cycles after the release, and it then completes normally.

=====================
4. Registers
=====================

The AXI4-Lite slave decodes a 64 KiB register space with 32-bit registers. The
access types used in the tables are defined below.

==========  ===========================================================================
Access      Meaning
==========  ===========================================================================
RW          Read and write
RO          Read only, writes are ignored and return OKAY
WO          Write only, reads return 0
W1C         Read, and writing 1 to a bit clears it
WC          Read, and any write clears the value
RWD         Read, and write only while the queue is disabled (section 4.2)
==========  ===========================================================================

4.1 Global registers
--------------------

The global registers are placed at offset 0x0000 as listed below.

=======  ===================  ======  ===========  ==========================================
Offset   Name                 Access  Reset        Content
=======  ===================  ======  ===========  ==========================================
0x000    ID                   RO      0x4F505701   Block identifier and version
0x004    CTRL                 RW      0x00000000   [0] ENABLE, fetch and launch only when 1
0x008    STATUS               RO      0x00000000   [0] BUSY
0x00C    CONFIG               RO      0x00801040   [7:0] queues, [15:8] jobs,
                                                   [31:16] scratchpad size in units of 16 KiB
0x010    IRQ_STATUS           W1C     0x00000000   Interrupt causes, bits below
0x014    IRQ_ENABLE           RW      0x00000000   Enables, same bits as IRQ_STATUS
0x018    FETCH_BACKOFF        RW      0x00000040   Cycles before an INVALID slot is fetched again
0x01C    SIGNAL_POLL          RW      0x00000100   Cycles between barrier signal polls
0x020    ERRLOG_COUNT         RO      0x00000000   [7:0] entries held, [31] OVERFLOW
0x024    ERRLOG_INFO          RO      0x00000000   Head entry, [5:0] queue and [31:16] code
0x028    ERRLOG_INDEX         RO      0x00000000   Packet index of the head entry
0x02C    ERRLOG_ADDR_LO       RO      0x00000000   Address [31:0] of the head entry
0x030    ERRLOG_ADDR_HI       RO      0x00000000   Address [63:32] of the head entry
0x034    ERRLOG_POP           WO      n/a          Any write removes the head entry and clears OVERFLOW
0x040    ECC_CORRECTED        WC      0x00000000   Corrected scratchpad errors, saturating
0x044    ECC_UNCORRECTABLE    WC      0x00000000   Uncorrectable scratchpad errors, saturating
0x080    PERF_DOORBELLS       WC      0x00000000   Doorbell writes
0x084    PERF_LAUNCHED        WC      0x00000000   Packets launched
0x088    PERF_RETIRED         WC      0x00000000   Jobs and barriers retired
0x08C    PERF_RD_BEATS        WC      0x00000000   Read data beats on the AXI4 port
0x090    PERF_WR_BEATS        WC      0x00000000   Write data beats on the AXI4 port
0x094    PERF_CYCLES_LO       WC      0x00000000   Cycles since reset or clear, [31:0]
0x098    PERF_CYCLES_HI       WC      0x00000000   Cycles since reset or clear, [63:32]
=======  ===================  ======  ===========  ==========================================

CONFIG reads 0x00101040 in the layout configuration. STATUS.BUSY is 1 while any
job or barrier is in flight, any packet fetch is outstanding or any AXI4
transaction is outstanding. Clearing CTRL.ENABLE stops new fetches and
launches, but jobs and barriers in flight continue, and doorbells are still
checked and recorded. A fetch that the block issued before the write took
effect can still be presented after its B response, and STATUS.BUSY reads 1
until it has returned.

The performance counters are 32 bits wide (PERF_CYCLES 64 bits) and wrap. A
write of any value to any of them clears all seven. PERF_CYCLES_HI is not
latched, so software reads HI, LO and HI again to get a consistent value. The
ECC counters stop at 0xFFFFFFFF.

The interrupt status bits are listed below. ``irq_o`` is the OR of the bits set
in both IRQ_STATUS and IRQ_ENABLE.

===  =====================  ===============================================================
Bit  Name                   Set when
===  =====================  ===============================================================
0    ERRLOG                 An entry is written into the error log
1    ERRLOG_OVERFLOW        An error occurs while the log holds 16 entries
2    ECC_CORRECTED          A single-bit scratchpad error is corrected
3    ECC_UNCORRECTABLE      A double-bit scratchpad error is detected
===  =====================  ===============================================================

The error log holds up to 16 entries in order of arrival. An error that finds
the log full is lost and sets ERRLOG_COUNT.OVERFLOW. While the log is empty the
head registers read 0, and a write to ERRLOG_POP only clears OVERFLOW. The
entries written for each error are given in section 14.

4.2 Queue context registers
---------------------------

Queue q (0 to 63) has 16 words at 0x1000 + 64 q. Word w is at 0x1000 + 64 q +
4 w, as listed below. Every word resets to 0.

=====  ===============  ======  ================================================================
Word   Name             Access  Content
=====  ===============  ======  ================================================================
0      BASE_LO          RWD     Ring base [31:6], bits [5:0] read 0
1      BASE_HI          RWD     Ring base [63:32]
2      SIZE_LOG2        RWD     [4:0] n, the ring holds 2^n slots, n from 1 to 16
3      PASID            RWD     [19:0] PASID of every transaction of the queue
4      RDIDX_ADDR_LO    RWD     Read-index write-back address [31:2], bits [1:0] read 0
5      RDIDX_ADDR_HI    RWD     Read-index write-back address [63:32]
6      CTRL             RW      [0] ENABLE, [1] ABORT (write 1, reads 0)
7      STATUS           RO      [1:0] state (0 disabled, 1 active, 2 error),
                                [15:8] jobs in flight, [31:16] error code
8      WR_INDEX         RO      Write index of the last accepted doorbell
9      RD_INDEX         RWD     Read index
10     FETCH_INDEX      RO      Index of the next packet to launch
11     HELD             RO      Suspended packets of this queue that still hold the barrier bit
12-15  reserved         n/a     Reads 0 with SLVERR, writes return SLVERR
=====  ===============  ======  ================================================================

Jobs in flight counts the launched jobs and executing barrier packets of the
queue, including RESUME jobs submitted through it. The error code is the status
code (section 6.4) that put the queue into the error state, and is 0 in the
other states. HELD and the jobs in flight count of STATUS change when a packet
retires, a few cycles after the B response of its completion record, so
software reads STATUS until no job is in flight before it disables the queue.

A write to a RWD word while the queue is active or in the error state returns
SLVERR and changes nothing. Writes to CTRL have the outcomes below. A write with
ABORT set is an abort, and its ENABLE bit is not used.

==========  =================================================  =========================================
State       Write to CTRL                                      Outcome
==========  =================================================  =========================================
disabled    ENABLE = 1, SIZE_LOG2 from 1 to 16                 Active, OKAY
disabled    ENABLE = 1, SIZE_LOG2 out of range                 No change, SLVERR
disabled    ENABLE = 0, or ABORT = 1                           No change, OKAY
active      ENABLE = 1                                         No change, OKAY
active      ENABLE = 0, no jobs in flight                      Disabled, OKAY
active      ENABLE = 0, jobs in flight                         No change, SLVERR
active      ABORT = 1                                          Error state with ABORTED, OKAY
error       ENABLE = 0, no jobs in flight                      Disabled, OKAY
error       ENABLE = 0, jobs in flight                         No change, SLVERR
error       ENABLE = 1, or ABORT = 1                           No change, OKAY
==========  =================================================  =========================================

Enabling a queue sets WR_INDEX and FETCH_INDEX to RD_INDEX, sets HELD to 0 and
clears the error code. Disabling a queue discards every packet fetched but not
launched, and those packets stay in the ring. The response to a write that
disables a queue is held until the queue's outstanding fetch, header releases
and read-index write-back have finished, so no late response lands in a queue
that is enabled again.

4.3 Doorbells
-------------

The doorbell of queue q is the word at 0x8000 + 0x100 q. A write carries the new
write index, and its handling is given in section 5.2. A doorbell write always
returns OKAY, whether or not it is accepted. A read of a doorbell returns the
queue's WR_INDEX.

4.4 Access rules
----------------

Registers are 32 bits wide and are always written whole. WSTRB is ignored and
address bits [1:0] are ignored. A read or write of an address not listed in
sections 4.1 to 4.3 returns SLVERR, and a read then returns 0. The slave takes
one write and one read at a time. AW and W may arrive in either order or
together, and the B response is sent after the write has taken effect. A read
and a write that are both waiting may be served in either order.

=====================
5. Command queues
=====================

5.1 Ring and indexes
--------------------

Each queue is a ring of 2^n slots of 64 bytes at BASE, which is 64-byte
aligned. Software programs the queue context and then enables the queue. The
slot of packet index i is at BASE + 64 (i mod 2^n). Indexes are free-running
32-bit packet counts and wrap at 2^32.

Three indexes describe a queue. The write index (WR_INDEX) is one past the last
packet that software has announced by a doorbell. The fetch index (FETCH_INDEX)
is the index of the next packet to launch, and the block reads no slot past it.
The read index (RD_INDEX) is one past the last packet whose slot the block has
released, and slots below it may be reused by software. The block keeps
RD_INDEX <= FETCH_INDEX <= WR_INDEX in modulo arithmetic, and WR_INDEX -
RD_INDEX never exceeds 2^n.

A producer submits a packet in these steps:

1. It claims slot i by advancing a write index that software keeps in host
   memory. The block never reads that location.
2. It waits until i - RD_INDEX < 2^n, using the value written back to
   RDIDX_ADDR.
3. It writes bytes 2 to 63 of the slot, then the 16-bit header at bytes 0 and
   1. The header must not be visible to the block before the body.
4. It writes i + 1 (or a later index covering only submitted packets) to the
   queue's doorbell.

Several producers may share a queue. They may ring their doorbells out of order,
and stale doorbells are ignored as described below.

5.2 Doorbells
-------------

A doorbell with value d to a queue with write index w, read index r and 2^n
slots is handled in this order:

1. If the queue is disabled or in the error state, the doorbell is dropped and
   logged as BAD_DOORBELL. The queue state does not change.
2. If d - w, computed modulo 2^32 and read as a signed number, is 0 or less,
   the doorbell is stale and is ignored without a log entry. This is the normal
   outcome when two producers ring out of order.
3. If d - r, computed modulo 2^32 and read as an unsigned number, exceeds 2^n,
   the queue enters the error state with BAD_DOORBELL.
4. Otherwise the write index becomes d.

Doorbells of one queue are handled in the order of their AXI4-Lite write
handshakes. PERF_DOORBELLS counts every doorbell write, including dropped and
stale ones.

5.3 Fetch and ownership
-----------------------

While CTRL.ENABLE is 1, the block fetches from every active queue whose fetch
index differs from its write index and that has room in its packet buffer. It
serves such queues round-robin. A fetch is one aligned 64-byte read of one slot
with read ID 0, so the header and the body of a slot are read in one atomic
beat.

The fetched header decides what happens to the slot:

* A slot of type INVALID (0) is not yet owned by the block. Its contents are
  discarded and the same slot is fetched again FETCH_BACKOFF cycles after the
  read data returned. The fetch index does not advance.
* A slot of type 1 to 6 is owned by the block. It is kept in the queue's packet
  buffer, and the fetch index advances when it launches.
* A slot of any other type holds a malformed packet (section 14).

No field of a slot is used before the block has seen its header valid. A
packet is fetched as valid and launched at most once.

The packet buffer of each queue holds one packet. A command packet leaves it
when it launches, and a barrier packet keeps it until the barrier completes,
so the next packet of that queue is fetched only then.

5.4 Header release and read-index write-back
--------------------------------------------

When a packet has launched, the block writes 0x0000 into bytes 0 and 1 of its
slot (one beat, WSTRB 0x3), so the header reads INVALID. After the B response
of that write, it advances the read index past the packet and writes the new
32-bit read index to RDIDX_ADDR (4 bytes with the matching strobes). Releases
of several packets may be coalesced into fewer read-index writes, but a
read-index write never covers a slot whose header release has not had its B
response. RD_INDEX shows the last value written back.

Because of this order, a slot that software can reuse never holds a valid
header from the previous packet, and no packet is executed twice.

5.5 Launch order and barrier bit
--------------------------------

A command packet launches when it takes a job-table entry, and a barrier packet
when it starts to wait on its signals. Packets of one queue launch in
packet-index order. A packet without the barrier bit launches when it is in the
queue's packet buffer and, for a command packet, a job-table entry is free.
Packets of different queues launch in any order. At most 16 jobs are in flight
in the whole block. Barrier packets do not take a job-table entry.

A packet with the barrier bit set launches only when its queue has no job or
barrier in flight and the queue's HELD count is 0 or less. Jobs of one queue may
complete in any order. The HELD count is described in section 13.

5.6 Barrier packets
-------------------

A BARRIER_AND or BARRIER_OR packet names up to five signal addresses, and a
zero address is skipped. From its launch until it completes, the queue launches
nothing after it. Each signal is a signed 64-bit value at a 64-byte aligned
address, normally the signal field of a completion record.

A barrier reads its signals with read ID 1 when it launches, and every
SIGNAL_POLL cycles each waiting barrier is read once, in round-robin order over
the waiting barriers. The block also reads the signals of a waiting barrier
again when it writes a completion record to one of their addresses (section
15). After each complete set of reads the barrier is evaluated as follows:

* If any signal is negative, the barrier fails. Its completion record gets
  BARRIER_FAILED and its queue enters the error state.
* Otherwise a BARRIER_AND completes when every non-null signal is 0, and a
  BARRIER_OR completes when any non-null signal is 0. Its completion record
  gets OK.
* Otherwise it waits for the next poll.

A barrier packet with no non-null signal completes at once with OK.

5.7 Fences
----------

The header carries an acquire scope and a release scope. The block has no
caches, so every scope value (0 to 3) has the same effect. Every read of a job
is issued after the job's packet launched. The completion record of every
packet is held until every write of the job has its B response, whatever the
release scope.

=====================
6. Packet formats
=====================

6.1 Header
----------

Every slot begins with the 16-bit header below.

=======  =============  ======================================================================
Bits     Field          Content
=======  =============  ======================================================================
[7:0]    type           0 INVALID, 1 SORT, 2 PARTITION, 3 JOIN, 4 RESUME, 5 BARRIER_AND,
                        6 BARRIER_OR, other values malformed
[8]      barrier        Barrier bit (section 5.5)
[10:9]   acquire scope  Any value, no effect (section 5.7)
[12:11]  release scope  Any value, no effect (section 5.7)
[15:13]  reserved       Ignored
=======  =============  ======================================================================

6.2 Command packet
------------------

SORT, PARTITION, JOIN and RESUME packets have the layout below. Bytes 2 to 7
and 48 to 63 are reserved and ignored.

======  ====  =================  ============================================================
Offset  Size  Field              Content
======  ====  =================  ============================================================
0       2     header             Section 6.1
8       8     descriptor_addr    Job descriptor, 64-byte aligned
16      8     output_base        Output region, 64-byte aligned
24      8     output_size        Output region size in bytes
32      8     continuation_addr  Continuation record, 64-byte aligned
40      8     completion_addr    Completion record, 64-byte aligned
======  ====  =================  ============================================================

A misaligned completion_addr makes the packet malformed. A misaligned
descriptor_addr, output_base or continuation_addr ends the job with
INVALID_DESCRIPTOR. A job writes only its scratch region, the first
bytes_written bytes of its output region, its continuation record and its
completion record. The continuation record is written only when the job
suspends. The block reads only ring slots, the signals of barrier packets and,
for each job, its descriptor, filter program, continuation record and row-ID
list, the lines of each column and null bitmap from its first row read to its
last (section 8.1), and its scratch region. Every read covers whole 64-byte
lines. For a RESUME packet, descriptor_addr names the descriptor of the
suspended job, output_base and output_size give the new output region, and
continuation_addr names the continuation written by the suspended job.

6.3 Barrier packet
------------------

BARRIER_AND and BARRIER_OR packets have the layout below. Bytes 2 to 7 and 56
to 63 are reserved and ignored.

======  ====  =================  ============================================================
Offset  Size  Field              Content
======  ====  =================  ============================================================
0       2     header             Section 6.1
8       8     signal_addr[0]     Signal 0, 64-byte aligned, 0 when not used
16      8     signal_addr[1]     Signal 1
24      8     signal_addr[2]     Signal 2
32      8     signal_addr[3]     Signal 3
40      8     signal_addr[4]     Signal 4
48      8     completion_addr    Completion record, 64-byte aligned
======  ====  =================  ============================================================

A misaligned non-zero signal address or a misaligned completion_addr makes the
packet malformed.

6.4 Completion record
---------------------

Every launched packet ends with one completion record, written as one aligned
64-byte beat with all strobes set. Its layout is given below, and bytes 48 to 63
are written as 0.

======  ====  =================  ============================================================
Offset  Size  Field              Content
======  ====  =================  ============================================================
0       8     signal             0 for OK, 2 for SUSPENDED, minus the status code otherwise
8       2     status             Status code, table below
10      2     queue_id           Queue the packet was submitted to
12      4     packet_index       Packet index of the packet in that queue
16      8     rows_written       Records written to the output region by this packet
24      8     bytes_written      Bytes of the output region used by this packet
32      8     required_bytes     Output size needed by a PARTITION that suspended, else 0
40      8     continuation_addr  Continuation written by this packet, else 0
======  ====  =================  ============================================================

Software writes 1 into the signal field before it submits the packet, so a
waiting barrier sees a positive value until the record lands. In a record with
a status other than OK or SUSPENDED, and in every barrier record, the fields at
16 to 47 are 0.

The status codes are listed below. The same codes appear in the error log and
in the queue STATUS register.

====  ===================  ==========================================================
Code  Name                 Meaning
====  ===================  ==========================================================
0     OK                   Completed
1     SUSPENDED            Output region full, continuation written (signal 2)
2     INVALID_DESCRIPTOR   A descriptor, filter program or continuation check failed
3     MEMORY_ERROR         An AXI4 error response on a read or write of the packet
4     SCRATCH_OVERFLOW     The scratch region is smaller than the job needs
5     ECC_ERROR            Uncorrectable scratchpad error in data of the job
6     ABORTED              Software aborted the queue
7     MALFORMED_PACKET     Packet header or address check failed (log only)
8     BARRIER_FAILED       A signal of the barrier packet was negative
9     QUEUE_ERROR          The queue entered the error state for another packet
10    BAD_DOORBELL         Doorbell out of range or to an inactive queue (log only)
====  ===================  ==========================================================

6.5 Continuation record
-----------------------

A job that suspends writes a 512-byte continuation record at its
continuation_addr before its completion record. The fields below are defined
for software and for the checks of a RESUME. The other bytes of the record are
private to the block.

======  ====  ================  =============================================================
Offset  Size  Field             Content
======  ====  ================  =============================================================
0       4     magic             0x4F50574E
4       4     origin_queue      Queue of the packet that first suspended, [5:0]
8       4     pass_kind         1 for a SORT merge pass, 2 for a JOIN probe pass, 3 for an
                                unmatched pass, other values private
12      4     merge_level       Private
16      8     emitted           Records already written to earlier output regions
24      8     cursor            Private
32      4     build_end1        JOIN, end of the level 1 build-side partitions, in lines
36      4     probe_end1        JOIN, end of the level 1 probe-side partitions, in lines
40      4     build_end2        JOIN, end of the level 2 build-side partitions, in lines
44      4     probe_end2        JOIN, end of the level 2 probe-side partitions, in lines
48      4     leaf_count        Runs merged by the suspended merge pass, else 0
52      4     reserved          Written as 0
56      4     join_walk         JOIN, partition of the suspended pass (see below)
64+8i   8     leaf_position[i]  Records of run i already emitted, i from 0 to 31
======  ====  ================  =============================================================

A SORT that suspends in its last merge pass (section 10.1) writes pass_kind 1,
leaf_count equal to the number of runs that pass merges, and one
leaf_position for each of those runs. Run i of that pass holds the surviving
rows i L to (i + 1) L - 1, counted in input order, where L is the run length of
the pass. Each leaf_position[i] counts how many records of run i are among the
first emitted records of the sorted output, so the positions add up to
emitted. Positions at and above leaf_count are written as 0. Every other
suspended pass writes leaf_count 0 and all positions 0.

A JOIN with a partitioned build side (section 12.3) writes where its partitions
lie in the scratch region. The four region ends count 64-byte lines from
scratch_base. Each region of the walk starts where the one before it ends, the
level 1 build side at scratch_base, and the level 2 build side at probe_end1.
The fields of join_walk are listed below. A JOIN whose build side fits on chip
writes all five fields as 0.

=======  ============  =============================================================
Bits     Field         Content
=======  ============  =============================================================
9:0      index1        Partition of level 1
19:10    index2        Partition of level 2, 0 at level 1
20       sub           1 inside a partition of level 2
24:21    bits2         Partition bits of level 2, 0 at level 1
25       saved         1 when the region ends are written
31:26    reserved      Written as 0
=======  ============  =============================================================

The region ends are written only when each of them is below 2^32 lines
(256 GiB from scratch_base). Otherwise saved is 0, the region ends are 0, and a
RESUME partitions both sides again before it goes to the saved partition. At
level 1, build_end2 and probe_end2 are 0.

A testbench compares magic, origin_queue, emitted, and, for a SORT suspended in
a merge pass, pass_kind, leaf_count and the 32 positions. The private fields
and the JOIN fields must not be compared, because the partition counts are
chosen by the block.

=====================
7. Job descriptor
=====================

7.1 Layout
----------

A job descriptor is 512 bytes (8 beats) at a 64-byte aligned address. Its
beats are arranged as shown below.

======  ====  ===========================================================================
Offset  Beat  Content
======  ====  ===========================================================================
0       0     Job fields (section 7.2)
64      1     Table 0 header, the SORT or PARTITION input or the JOIN build side (section 7.3)
128     2     Table 0 column addresses, columns 0 to 3 (section 7.4)
192     3     Table 0 column addresses, columns 4 to 7
256     4     Table 1 header, the JOIN probe side, ignored by other commands
320     5     Table 1 column addresses, columns 0 to 3
384     6     Table 1 column addresses, columns 4 to 7
448     7     Reserved, ignored
======  ====  ===========================================================================

7.2 Job fields
--------------

Beat 0 holds the fields below. Byte 7 is reserved.

======  ====  ===============  ==============================================================
Offset  Size  Field            Content
======  ====  ===============  ==============================================================
0       1     op               1 SORT, 2 PARTITION, 3 JOIN
1       1     join_type        0 inner, 1 left outer, 2 right outer, 3 semi, 4 anti
2       1     partition_bits   p, 2^p partitions, 0 to 10
3       1     partition_mode   0 radix, 1 hash
4       1     num_keys         Key columns, 1 to 4
5       1     num_predicates   Filter predicates, 0 to 8, 0 for no filter
6       1     filter_tree      AND/OR tree of the filter (section 9.3)
8       8     scratch_base     Scratch region in memory, 64-byte aligned
16      8     scratch_size     Scratch region size in bytes
24      8     filter_addr      Filter program (section 9), 64-byte aligned
32      8     key[0]           Key definition 0, most significant key column
40      8     key[1]           Key definition 1
48      8     key[2]           Key definition 2
56      8     key[3]           Key definition 3
======  ====  ===============  ==============================================================

Each key definition has the layout below. Key definitions at and above
num_keys are ignored.

======  ====  ==============  ===============================================================
Offset  Size  Field           Content
======  ====  ==============  ===============================================================
0       1     column          Column of table 0
1       1     kind            0 unsigned, 1 signed, 2 binary32, 3 binary64, 4 string
2       1     width           Value bytes, 1, 2, 4 or 8 for integers, 4 for binary32,
                              8 for binary64 and 1 to 64 for strings
3       1     flags           [0] descending, [1] nulls last, [7:2] ignored
4       1     probe_column    Column of table 1 (JOIN only)
5       3     reserved        Ignored
======  ====  ==============  ===============================================================

The op, join_type and partition fields are used only by the commands they
belong to, but are checked as given in section 7.5.

7.3 Table header
----------------

Beats 1 and 4 hold a table header with the fields below. Bytes 17 to 31 are
reserved.

======  ====  ===============  ==============================================================
Offset  Size  Field            Content
======  ====  ===============  ==============================================================
0       8     row_count        Rows of the table (list entries for a gather)
8       8     rowid_list       Row-ID list, 8-byte aligned, 0 for a scan
16      1     num_columns      Columns, 1 to 8
32+4c   2     shape[c].stride  Bytes between the values of consecutive rows of column c
34+4c   1     shape[c].width   Value bytes of column c
35+4c   1     shape[c].flags   [0] has_nulls, [7:1] ignored
======  ====  ===============  ==============================================================

7.4 Column addresses
--------------------

Beats 2, 3, 5 and 6 each hold four column address pairs. Column c of a table is
in beat 2 + c/4 (table 0) or 5 + c/4 (table 1), at the byte offset below within
the beat, with k = c mod 4.

======  ====  ===============  ==============================================================
Offset  Size  Field            Content
======  ====  ===============  ==============================================================
16k     8     base             Address of the value of row 0
16k+8   8     null_bitmap      Null bitmap, read only when has_nulls is 1
======  ====  ===============  ==============================================================

Column entries at and above num_columns are ignored.

7.5 Descriptor checks
---------------------

After launch the block reads the descriptor, and the filter program when
num_predicates is not 0, and checks the items below. The first failure ends the
job with INVALID_DESCRIPTOR before any pass starts, and nothing is written to
the output or scratch region.

1. descriptor_addr, output_base and continuation_addr are 64-byte aligned.
2. op is 1, 2 or 3 and equals the packet type. For a RESUME packet op may be
   any of the three.
3. num_keys is 1 to 4, and num_columns of every table used is 1 to 8.
4. For every key, column < num_columns of table 0, kind is 0 to 4, width is
   valid for kind (table in section 7.2), and shape[column].width equals width.
   For a JOIN, also probe_column < num_columns of table 1 and the probe
   column's width equals width.
5. For every column used by a key or a predicate, stride >= width, base is a
   multiple of the width for integer and float kinds, stride is a multiple of
   that alignment, and null_bitmap is not 0 when has_nulls is 1.
6. rowid_list is 8-byte aligned when it is not 0.
7. key_bytes (section 8.2) is 4 to 68.
8. partition_bits <= 10 and partition_mode <= 1 (checked for every op).
9. join_type <= 4 (checked for every op).
10. scratch_base is 64-byte aligned.
11. num_predicates <= 8, and when it is not 0, filter_addr is not 0 and is
    64-byte aligned and the filter program passes the checks of section 9.4.
12. For a RESUME, the continuation record's magic is 0x4F50574E and its
    origin_queue is below 64.

The scratch size is checked next (sections 10, 11 and 12), and a shortfall ends
the job with SCRATCH_OVERFLOW, also before any pass starts.

=====================
8. Keys and records
=====================

8.1 Column values
-----------------

Row r of a scan is the row with index r, from 0 to row_count - 1. For a gather
(rowid_list not 0), row r of the table is the row whose index is the 64-bit
entry r of the row-ID list. The value of a row with index x in column c is the
width bytes at base + x * stride. Integer and float values are little-endian,
and string bytes are taken in address order.

When has_nulls is 1, bit (x mod 8) of the byte at null_bitmap + floor(x / 8)
is 1 when the value of row index x is null. When has_nulls is 0 no value of the
column is null and null_bitmap is not read.

A column scan reads every 64-byte line from the value of its first row to that
of its last. A column whose stride exceeds 64 bytes therefore costs about
stride / 64 beats a row.

The row ID of a record is r for a scan and the row-ID list entry for a gather.
The input position of a record is r in both cases.

8.2 Key normalization
---------------------

The normalized key is the concatenation of the encodings of the key columns in
key order. Normalized keys compare as unsigned byte strings (memcmp order), and
the encoding is chosen so that this order is the required order of the values.

A key column is nullable when its column has has_nulls set. For a JOIN a key
column pair is nullable when either side has has_nulls set, and then both sides
carry the null byte. The encoding of a nullable column starts with one null
byte, which is not inverted by descending order:

============  ===========  ==============
Value         Nulls first  Nulls last
============  ===========  ==============
null          0x00         0x01
not null      0x01         0x00
============  ===========  ==============

The value bytes follow, most significant byte first, width bytes for every
kind. They are built in three steps:

1. Canonical value. For binary32 and binary64, -0.0 becomes +0.0 and every NaN
   becomes the positive quiet NaN 0x7FC00000 (binary32) or 0x7FF8000000000000
   (binary64). Other kinds are unchanged.
2. Order encoding, as listed below.
3. Direction. For a descending key column every value byte is inverted.

The order encoding of each kind is given below.

====================  =====================================================================
Kind                  Order encoding of the value bytes
====================  =====================================================================
unsigned              Value, big-endian
signed                Value, big-endian, with the sign bit inverted
binary32, binary64    Bits big-endian. A negative value inverts every bit, a positive one
                      inverts only the sign bit
string                The stored bytes in address order
====================  =====================================================================

The value bytes of a null are 0x00 after all three steps, in either direction.
The canonical NaN sorts above +Inf, and -0.0 and +0.0 compare equal, so they
keep their input order.

key_bytes is the sum of the widths of the key columns plus one for each
nullable key column, from 4 to 68.

For example, a nullable signed 32-bit column holding -2, descending with nulls
last, is encoded as the null byte 0x00 followed by 0x80000001. The value
0xFFFFFFFE becomes 0x7FFFFFFE when its sign bit is inverted and 0x80000001 when
every byte is inverted for descending order.

8.3 Record slots
----------------

Inside the block and in scratch memory a record occupies a slot of S bytes,
where S = roundup16(roundup8(key_bytes) + 8), from 16 to 80. The slot holds
the key bytes from byte 0, zero padding up to byte S - 8, and the 64-bit row ID
(little-endian) at byte S - 8. PARTITION output uses the slot format. SORT
output uses the compact format of section 10.2, and JOIN output the formats of
section 12.2.

=====================
9. Filter program
=====================

9.1 Evaluation
--------------

When num_predicates is not 0, each row of the input tables is tested by the
filter when it is first read, before its key is built, and a row that fails is
dropped. A dropped row takes no part in the job. It is not sorted, not partitioned, never matches and
is never emitted as an unmatched row. The surviving rows keep their row IDs
and input positions. For SORT and PARTITION the filter tests the rows of table
0, and for JOIN the rows of both tables.

Each predicate tests one column value against constants. Values and constants
are compared as normalized values, which are the value bytes of section 8.2
for the predicate's kind, ascending, without a null byte. A predicate on a null
value is false, whatever its negate flag.

9.2 Program layout
------------------

The filter program is at filter_addr. Beat 0 holds eight predicate entries of
8 bytes, entry i at byte 8 i. Entries at and above num_predicates are ignored.
The entry layout is given below.

======  ====  ==============  ===============================================================
Offset  Size  Field           Content
======  ====  ==============  ===============================================================
0       1     column          Column index within the predicate's table
1       1     kind            Value kind, same codes as a key definition
2       1     op              Operator, table below
3       1     flags           [0] negate, [1] table (0 table 0, 1 table 1), [7:2] ignored
4       1     count           Number of constants for IN, 1 to 16, ignored for other operators
5       1     reserved        Ignored
6       2     const_offset    Byte offset of the first constant from filter_addr,
                              a multiple of 8 and at least 64
======  ====  ==============  ===============================================================

The width of the predicate is the width of its column. Each constant takes
C = roundup8(width) bytes and holds the normalized value in its first width
bytes followed by zero bytes. The constants of one predicate are consecutive
from const_offset, and constants of different predicates may be placed
anywhere after beat 0. The operators are listed below, with v the row's
normalized value and c0, c1 and so on the constants.

====  ======  =========  ===================================================================
Code  Name    Constants  True when
====  ======  =========  ===================================================================
0     EQ      1          v = c0
1     LT      1          v < c0
2     LE      1          v <= c0
3     GT      1          v > c0
4     GE      1          v >= c0
5     RANGE   2          c0 <= v and v <= c1
6     IN      count      v equals one of c0 to c(count-1), stored in non-decreasing order
====  ======  =========  ===================================================================

For a non-null value the predicate result is the operator result, inverted when
negate is 1. Because comparison uses the canonical normalized value, -0.0
equals +0.0 and every NaN equals every other NaN.

9.3 AND/OR tree
---------------

The predicate results are combined by a fixed binary tree of seven nodes, and
bit k of filter_tree chooses the operation of node k (0 AND, 1 OR). Bit 7 is
ignored. The nodes are wired as shown below.

====  ===========  ===========
Node  Input a      Input b
====  ===========  ===========
0     predicate 0  predicate 1
1     predicate 2  predicate 3
2     predicate 4  predicate 5
3     predicate 6  predicate 7
4     node 0       node 1
5     node 2       node 3
6     node 4       node 5
====  ===========  ===========

Node 6 is the root, and a row passes when the root is true. When the tree is
evaluated for a row of table t, predicate i is absent if i >= num_predicates
or its table flag is not t. A node with one absent input passes its other input
through, and a node with two absent inputs is absent. A row passes when the
root is absent. For example, num_predicates = 3 with filter_tree = 0x01 gives
(p0 OR p1) AND p2.

9.4 Filter checks
-----------------

Each predicate below num_predicates must satisfy the checks below, or the job
ends with INVALID_DESCRIPTOR.

1. op is 0 to 6, and for IN, count is 1 to 16.
2. The table flag is 0 for SORT and PARTITION.
3. column < num_columns of its table, kind is 0 to 4, and the column width is
   valid for kind and passes check 5 of section 7.5.
4. const_offset is a multiple of 8 and at least 64.
5. The constants of an IN are in non-decreasing memcmp order.

=====================
10. SORT
=====================

10.1 Passes
-----------

A SORT reads table 0, filters its rows and writes the records in ascending
normalized-key order to the output region. Records with equal keys keep their
input order, so the output is a stable permutation of the surviving rows.

The sort runs in passes. Run generation cuts the surviving rows, in input
order, into runs of R records, the last possibly fewer, and sorts each run.
R = 1024 B and B = min(32, floor(M / (4096 S))) with M the scratchpad size in
bytes. With the 2 MiB scratchpad R is 32,768 for S = 16 and 6,144 for S = 80.
A block built with a smaller scratchpad sorts shorter runs (R = 4,096 for
S = 16 with 256 KiB), and a SORT whose B is 0 ends with SCRATCH_OVERFLOW.
Merge passes of up to 32 ways then reduce the runs to one. A merge pass merges
each group of 32 consecutive runs into one run, so the runs read by merge level
k hold R 32^k records, the last of them possibly fewer. The last merge pass is
the one whose input has at most 32 runs. The runs and the merge levels thus
follow from the surviving rows, but the scratch region follows from the rows
before filtering. With N the row_count of table 0 before filtering and
n = ceil(N / R), the job needs the scratch region listed below.
A SORT with n of 2 or more writes its runs to the scratch region and always
ends with a merge pass, also when the filter leaves a single run.

=============  ======================================================
n              Scratch region needed (bytes)
=============  ======================================================
0 or 1         0, the single run is written to the output region
2 to 32        N S
more than 32   2 N S
=============  ======================================================

Runs are placed in the scratch region in slot format, and the scratch contents
are undefined after the job.

10.2 Output format
------------------

Each output record is the key_bytes bytes of the normalized key followed by the
64-bit row ID, little-endian, so out_bytes = key_bytes + 8. Records are packed
densely from output_base without padding. The completion record gives
rows_written records and bytes_written = rows_written times out_bytes.

A SORT of zero rows, or of a table whose rows are all dropped by the filter,
completes with OK and zero rows, and writes nothing to the output region.

=====================
11. PARTITION
=====================

11.1 Partition function
-----------------------

A PARTITION reads table 0, filters its rows and places each record in one of
2^p partitions, with p = partition_bits. With p = 0 every record is in
partition 0. For p >= 1 the partition is chosen as below.

* In radix mode the partition is the top p bits of the normalized key, which
  are the top p bits of the big-endian 16-bit value of key bytes 0 and 1. Note that for a nullable
  first key column this is decided mostly by the null byte.
* In hash mode the partition is the top p bits (bits 63 down to 64 - p) of the
  64-bit hash H of the normalized key defined below.

The hash H of a normalized key k of L = key_bytes bytes is computed in three
steps, with all arithmetic modulo 2^64:

1. Split k into m = ceil(L / 8) words. Word j is the big-endian value of bytes
   8j to 8j + 7, with missing bytes taken as 0.
2. Fold the words. Start with x = 0, and for j from 0 to m - 1 set
   x = rotl(x, 5) XOR word j, where rotl rotates left by 5 bit positions.
3. Mix. Set x = x XOR (x >> 31), then x = x * 0x9E3779B97F4A7C15, and finally
   H = x XOR (x >> 29).

The examples below can be used to check an implementation of H.

===============================  ====================  =================
Normalized key (hex)             H                     Partition, p = 10
===============================  ====================  =================
01020304                         0x8242E839C1871F46    521
0000000000000001                 0x9E3779BD8EF1B1DE    632
0102030405060708090A0B0C         0x6BF4D42CEAF02D70    431
===============================  ====================  =================

11.2 Output layout
------------------

The output region starts with a header of two tables of 2^p 64-bit entries,
followed by the partitions in partition order. The layout is given below, with
D = roundup64(16 * 2^p) and count[j] the records in partition j.

=========================  ==========  ==============================================
Offset                     Size        Content
=========================  ==========  ==============================================
0                          8 * 2^p     Histogram, entry j = count[j]
8 * 2^p                    8 * 2^p     Offset table, entry j = byte offset of
                                       partition j from output_base
D                          see below   Partition 0, then partition 1 and so on
=========================  ==========  ==============================================

Partition 0 starts at D, and partition j starts at offset[j - 1] +
roundup64(count[j - 1] S), so an empty partition takes no bytes. Each partition
holds its records in slot format, in input order, so the partitioning is
stable. Padding bytes, after each partition and between the offset table and
D, are not written.

The required size of the region is D + sum over j of roundup64(count[j] S). On
completion, rows_written is the number of records and bytes_written is the
required size.

11.3 Region check
-----------------

A PARTITION first counts the records of every partition. When the required
size exceeds output_size, the job suspends before any record or header is
written to the output region, with rows_written = 0, bytes_written = 0 and
required_bytes set to the required size. A RESUME with a large enough region
then performs the whole PARTITION into the new region. A PARTITION never
suspends after its first output write. It needs no scratch region.

=====================
12. JOIN
=====================

12.1 Matching
-------------

A JOIN builds a hash table from table 0 (the build side) and probes it with
every row of table 1 (the probe side). Key definition i pairs column
key[i].column of table 0 with column key[i].probe_column of table 1, with the
kind, width, direction and null placement of the key definition. Both sides are
normalized as described in section 8.2 with the join nullable rule. A probe row
and a build row match when their normalized keys are equal and neither has a
null in any key column. A null key therefore never matches, and -0.0 matches
+0.0.

12.2 Join types and output
--------------------------

The output region receives one record for each item listed below. The order of
the records is free, and a testbench compares them as a multiset.

===========  ================================================================  ===========
Join type    Records                                                           Bytes each
===========  ================================================================  ===========
inner        (probe ID, build ID) for every matching pair                      16
left outer   Every matching pair, and (probe ID, all-ones) for each probe row  16
             with no match
right outer  Every matching pair, and (all-ones, build ID) for each build row  16
             with no match
semi         (probe ID) once for each probe row with at least one match        8
anti         (probe ID) once for each probe row with no match                  8
===========  ================================================================  ===========

A pair record holds the probe row ID at byte 0 and the build row ID at byte 8.
All-ones is 0xFFFFFFFFFFFFFFFF. Records are packed densely from output_base,
and bytes_written = rows_written times the record size. Rows with a null key
count as rows with no match, and rows dropped by the filter are never emitted.
Duplicate keys on both sides give every pair.

12.3 Large build sides
----------------------

With Nb and Np the row counts of tables 0 and 1 before filtering, the build
side is taken on chip when Nb <= C. The limit is C = floor(SpmBytes * 5 / 8 /
(20 + T)), where SpmBytes is the scratchpad size (2 MiB, or 256 KiB in the
layout configuration), T = 0 when key_bytes <= 8 and T = S otherwise. C is 65,536 for keys of up to 8 bytes at full size. Otherwise
the block partitions both sides into the scratch region by the hash of section
11.1 and joins the partitions one at a time. A partition whose build side is
still above C is partitioned again with the next, unused bits of the same hash.
The block chooses the partition counts. After this second level a partition
that is still above C keeps its excess tuples in overflow chains in the scratch
region. Chains are used only where hash bits cannot separate the keys, which
with this hash means many duplicates of one key. None of this changes the
result.

The scratch region needed by a JOIN is listed below.

================  ==========================================
Build side        Scratch region needed (bytes)
================  ==========================================
Nb <= C           Nb S
Nb > C            2 (Nb + Np) S + Nb max(S, 24)
================  ==========================================

The last term holds the overflow chains in memory. A chain line in memory
holds three tuples in 64 bytes, so 16-byte slots are counted at 24 bytes a
tuple. The rest of that term covers the partition headers and padding of
section 11.2.

12.4 Overflow chains
--------------------

A build tuple is placed in the less occupied of its two candidate buckets, and
each bucket holds four tuples. A tuple that finds both full is chained. The
chained bucket gives one of its slots to the link of the chain, and a chain
line holds three tuples. A tuple takes the lowest free slot of its bucket or
chain line, and a link takes slot 3. Chain lines are taken first from the
on-chip overflow area, which is the part of the job's scratchpad allocation
that the buckets, the tuple store of keys longer than 8 bytes and the match
bits of a right outer join leave free. When that area is full a chain
continues in the scratch region, and the probe reads those lines with read ID
3 (section 16.2).

A partition that is still above C after the second level has its buckets
sized for C build tuples rather than for its own row count, and uses at most
floor((C - 7) / 3) lines of the on-chip overflow area, which is 4,366 lines
for 80-byte slots at full size. The two candidate buckets of one key hold
seven of its tuples, so a partition of one key keeps at most C tuples on chip
and chains the rest in the scratch region. The on-chip JOIN and partitions of
at most C build tuples use the whole overflow area.

The build keeps the last four chain lines that it added to in a cache. A chain
line in memory is written exactly once, when its three tuple slots are full,
when the cache evicts it, or at the end of the build pass. A line that has left
the cache is not added to again, and the next tuple of its chain starts a new
line. The build pass ends only after every chain line write has its B response.

A chain in memory is read with several bursts in flight. Chain lines in memory
are allocated at rising addresses and each new line links to the previous
one, so the probe reads the lines below the one it needs next before their
links are known. The first burst runs from the needed line down to the start
of its aligned 1 KiB block or to chain line 0, whichever is higher, and every
later burst of the walk covers the next block down, again ending at chain
line 0. No chain burst crosses a 4 KiB boundary, addresses a line below chain
line 0 or addresses a line above the one the walk needs next. A burst is
issued only when the probe can hold all of its lines, and at most 21 chain
bursts are in flight (section 16.2). Lines that turn out not to belong to the
chain are dropped. An error response on a chain line ends the job with
MEMORY_ERROR only when the probe uses that line, and an error response on a
dropped line has no effect.

12.5 Hash table format
----------------------

The hash table of a JOIN pass is made of bucket lines and chain lines of 64
bytes. Each line holds four slots of 16 bytes, slot s at bytes 16s to 16s + 15.
Buckets and the chain lines of the on-chip overflow area stay in the
scratchpad and can be seen only by a testbench of the hash-join unit. Chain
lines in the scratch region are written to memory in the same format, and
chain line n lies 64n bytes after the start of the chain area of its pass.

The row field (bytes 8 to 15) of a slot decides what the slot holds, as listed
below.

========  ==========================  ==========================================
Slot      Bytes 0 to 7                Bytes 8 to 15
========  ==========================  ==========================================
Data      Key field                   Build row ID, or the tuple index when
                                      key_bytes > 8 (never all-ones)
Empty     0                           All-ones
Link      Link word, bit 63 set       All-ones
========  ==========================  ==========================================

The key field depends on the key length.

* For key_bytes <= 8 it holds the normalized key, key byte i at slot byte i,
  with zero padding up to byte 7.
* For key_bytes > 8 it holds the fingerprint of the key, which is the hash H
  of section 11.1 over the whole normalized key, as a little-endian 64-bit
  value. The whole record, in the slot format of section 8.3, is kept in an
  on-chip tuple store at the tuple index. The tuple index counts the records
  of the build pass from 0 in input order, including records with a null key.

A probe key longer than 8 bytes is compared in full with every build tuple
whose fingerprint equals its own, and a pair is formed only when the two
normalized keys are equal. Keys that differ only after a long common prefix
therefore cost a full compare only when their hashes are equal. A fingerprint
match alone never forms a pair.

A bucket that has a chain holds the link in slot 3, and so does every chain
line that is followed by another. The fields of the link word, taken as a
little-endian 64-bit value, are given below.

========  ==========  ==========================================================
Bits      Field       Content
========  ==========  ==========================================================
63        link        1
62        memory      1 when the next line is in the scratch region, 0 when it
                      is in the on-chip overflow area
61:48     reserved    0
47:32     tags        Bit t is 1 when the chain holds a tuple with tag t
31:0      line        Next chain line, the line number n in the scratch region
                      or the scratchpad line in the overflow area
========  ==========  ==========================================================

The tag of a tuple is the XOR of the sixteen 4-bit groups of its key field.
The tags of a bucket link cover every tuple of the chain behind it, so a probe
follows the chain only when the tag of its own key field is set there. Data
slots are filled from slot 0 up, so no data slot follows an empty one in a
line.

======================
13. Suspend and resume
======================

13.1 Suspend
------------

A job suspends when its output region cannot take the next record. For SORT
and JOIN the record that does not fit, and every later one, is not written, so
the region holds rows_written = floor(output_size / record size) records. For
SORT these are the first rows_written records of the sorted output. A PARTITION
suspends only as described in section 11.3.

A suspending job writes its continuation record, waits for the B responses of
all its writes and for the last beat of all its reads, and then writes its
completion record with status SUSPENDED, signal 2 and continuation_addr set.
It then frees its job-table entry, and no later pass of the job runs.

Software must leave the descriptor, the input tables and the filter program
unchanged from the submission of a packet until its completion record, and, for
a job that suspends, until its last RESUME completes. A PARTITION reads its
input twice and a JOIN may read its build side again on a RESUME, so a table
changed in between gives an undefined result. For a JOIN, the same rule holds
for the scratch region, which keeps the partitions that a RESUME reads.

13.2 Resume
-----------

A RESUME packet continues a suspended job. It reads the continuation record and
the descriptor, rebuilds what the suspended pass needs, and writes the records
not yet emitted to the new output region from its start. Every pass is
deterministic, so across the suspended job and its RESUME packets every output
record is written exactly once.

A SORT suspended in its last merge pass resumes that pass with run i read from
record leaf_position[i] on. The records before those positions are neither read
nor compared again, so the pass reads at most the remaining records of each run
and one partial line at the start of each run. Equal keys still leave in run
order, which keeps the output of section 10.1 unchanged. A continuation of any
other pass_kind resumes its pass from the start and drops the first emitted
records, and its leaf fields are ignored.

A JOIN resumes in the partition where it stopped. With saved set to 1, no
partition pass runs again. The RESUME reads the histogram and offset table of
the saved partition from the scratch region, builds its hash table again and
probes it from its first probe record, dropping the records that the partition
had already emitted. The partitions after it follow as in the suspended job.
An unpartitioned JOIN builds and probes again in the same way. A right outer
JOIN suspended in its unmatched pass probes the partition again without
emitting and then emits the unmatched build rows that were not yet emitted.

The continuation of a JOIN is checked after the checks of section 7.5 and the
scratch size check, with p1 the level 1 partition bits that the block chooses
for the build side. It must meet every rule below, or the RESUME ends with
INVALID_DESCRIPTOR and writes nothing to its output or scratch region:

1. pass_kind is 2 (probe), or 3 (unmatched) for a right outer join.
2. merge_level is 0, and the private count of records already emitted by the
   suspended pass is at most emitted.
3. For a JOIN whose build side fits on chip, the region ends and join_walk are
   all 0.
4. For a partitioned JOIN, index1 < 2^p1. With sub set, bits2 is 1 to 10 and
   index2 < 2^bits2, and with sub clear, bits2 and index2 are 0.
5. With saved set, 0 < build_end1 < probe_end1 <= scratch_size / 64 at level 1,
   with build_end2 and probe_end2 at 0, and 0 < build_end1 < probe_end1 <
   build_end2 < probe_end2 <= scratch_size / 64 at level 2. With saved clear,
   the four region ends are 0.

A continuation that meets these rules but was changed by software gives an
undefined result.

The continuation of a SORT with pass_kind 1 is checked once the surviving rows
are known, after the checks of section 7.5 and the scratch size check. It must
meet every rule below, or the RESUME ends with INVALID_DESCRIPTOR and writes
nothing to its output region:

1. The last merge pass of the SORT (section 10.1) merges exactly leaf_count
   runs.
2. Every leaf_position[i] with i below leaf_count is at most the record count
   of run i of that pass.
3. The positions below leaf_count add up to emitted.

The rows_written of a RESUME counts only the records in its own region. A
RESUME may itself suspend, and it then writes a new continuation record at the
same continuation_addr, with the emitted count covering every earlier region
and the origin_queue unchanged.

A RESUME runs with the PASID of the queue it is submitted to. It may be
submitted to any queue.

13.3 HELD and the barrier bit
-----------------------------

A suspended packet still holds the barrier bit of its queue, so a later
barrier-bit packet of that queue waits until the suspended work has finished.
This is counted in the HELD register of the queue:

* When a SORT, PARTITION or JOIN completes with SUSPENDED, HELD of its queue is
  incremented.
* When a RESUME completes with OK, HELD of the origin queue named in its
  continuation record is decremented. HELD is a signed count and may read -1
  (0xFFFFFFFF), because software can submit the RESUME as soon as it sees
  SUSPENDED in the completion record, and the RESUME can then complete before
  the suspended job has retired.
* A RESUME that ends with any other status changes no HELD count, because the
  suspended work can still be resumed.

Each change takes effect when the packet retires (section 4.2).

A barrier-bit packet launches only when HELD of its queue is 0 or less (section 5.5).
A RESUME that sits in the same queue behind such a packet can therefore never
launch. When a barrier-bit packet follows the suspended packet in its queue,
the RESUME must be submitted through another queue. A RESUME with the barrier
bit set on its own origin queue never launches either.

=====================
14. Errors and abort
=====================

14.1 Outcomes
-------------

Every error has the outcome given below. Except where noted, the queue enters
the error state and one error log entry is written with the queue, the packet
index, the code and the address shown. A malformed packet and a packet whose
fetch got an error response take effect when they reach the head of the queue,
so every packet before them launches normally.

======================================  ==================  ========================================
Error                                   Code                Outcome and logged address
======================================  ==================  ========================================
Doorbell to a disabled or error queue   BAD_DOORBELL        Doorbell dropped, queue state unchanged,
                                                            index = doorbell value, address 0
Doorbell over range (section 5.2)       BAD_DOORBELL        Index = doorbell value, address 0
Malformed packet                        MALFORMED_PACKET    Not launched, no completion record,
                                                            address = slot address
Error response on a packet fetch        MEMORY_ERROR        Not launched, no completion record,
                                                            address = slot address
Descriptor or filter check failed       INVALID_DESCRIPTOR  Job ends, address = descriptor_addr
Scratch region too small                SCRATCH_OVERFLOW    Job ends, address = scratch_base
Error response on a job read or write   MEMORY_ERROR        Job ends, address = AxADDR of the burst
Error response on a used chain line     MEMORY_ERROR        Job ends, address = that line (section 12.4)
Uncorrectable scratchpad error          ECC_ERROR           Job ends, address 0
Error response on a signal read         MEMORY_ERROR        Barrier ends, address = signal address
Negative signal                         BARRIER_FAILED      Barrier ends, address = signal address
Software abort                          ABORTED             Index = RD_INDEX at the abort, address 0
Output region full                      SUSPENDED           Not an error, no log entry
======================================  ==================  ========================================

The entry of a doorbell error is in the error log at most 4 cycles after the
B response of the doorbell write. When a job or barrier has an error of its
own, its queue enters the error state within the window given in section
15.1.

A job or barrier that ends with an error code still writes its completion record
with that code, after all of its writes have their B responses. An error
response to the completion record write itself is logged as MEMORY_ERROR with
the record's address and puts the queue into the error state. An error in a
header release is handled the same way, and the read index does not advance
past that packet, so RD_INDEX stays at it. An error in a read-index write-back is
logged with the index that the failed write carried, which is one past the
last packet it releases, and with the write's 64-byte aligned address, and
RD_INDEX takes that index.

A job that ended with an error of its own and then gets an error response on
its completion record write has two entries, both with its packet index. The
job error is logged first and the MEMORY_ERROR of the record follows it. The
queue error code is that of the job error. Each entry sets ERRLOG, and an
entry that finds the log full is lost and sets OVERFLOW like any other. The
job counts once in PERF_RETIRED. Its own outcome still applies to HELD, so
HELD keeps counting a suspended packet whose record write failed until the
queue is enabled again.

When more than one burst of a job gets an error response, the logged address
is the AxADDR of one of those bursts.

14.2 Error state
----------------

When a queue enters the error state, the block stops fetching and launching
from it and discards its fetched but unlaunched packets, which stay in the ring.
A fetch that the block issued before the queue entered the error state can
still be presented afterwards. Its data is discarded and the packet stays in
the ring.
Every other job and waiting barrier of the queue is ended with QUEUE_ERROR, or
with ABORTED when the cause was a software abort. Each ended job stops issuing
requests, its issued bursts complete on the port (every issued AW gets all its
W beats, and read data is drained and dropped), and then its completion record
is written. Jobs ended this way are not logged individually.

Once every job and barrier of the queue has ended and its launched packets have
been released, RD_INDEX is the index of the first packet that did not launch.
A barrier packet in another queue that waits on a signal of an ended job reads
a negative value and fails.

An ended job keeps its engines until its end has reached the input register
of each of them, which is at least two cycles after the job is ended. A job of
another queue that starts on the same engines in the following cycles
therefore runs as if the ended job had never used them.

After an error the output region and scratch region of the ended jobs are
undefined, except that nothing is written outside them. Software recovers by
disabling the queue once its jobs in flight reach 0, setting RD_INDEX, enabling
the queue and ringing the doorbell again.

=====================
15. Ordering rules
=====================

15.1 Guaranteed order
---------------------

The rules below hold wherever two requests meet on one address or resource.

=================================================  ===================================================
Requests                                           Outcome
=================================================  ===================================================
Two doorbells of one queue                         Handled in AXI4-Lite handshake order, and the
                                                   later one is stale if its index is not ahead
Doorbell and queue register write                  Handled in AXI4-Lite handshake order, one write
                                                   at a time
Register read after a doorbell's B response        Sees the doorbell applied (WR_INDEX is the
                                                   doorbell value unless it was stale or dropped)
Register read while a doorbell is in progress      The order is free
Abort and launch of the next packet                Either the packet launched before the abort took
                                                   effect and ends with ABORTED, or it did not launch
                                                   and stays in the ring, and which one is free
Disable and launch of the next packet              Either the packet launched before the disable
                                                   took effect and the write answers SLVERR, or it
                                                   stays in the ring and the write answers OKAY, and
                                                   which one is free
Clearing CTRL.ENABLE and a launch                  No packet launches after the cycle in which the
                                                   write's BVALID is first asserted
Abort and a job that is completing                 A job whose completion record was already issued
                                                   keeps its status. A job whose reads and writes
                                                   had all completed when the abort took effect
                                                   keeps its status or gets ABORTED, and which one
                                                   is free. Every other job gets ABORTED
Job or barrier error and a request of its queue    The queue enters the error state at some cycle
                                                   from the error to the retire of that packet
                                                   (section 4.2). A launch, doorbell or abort of the
                                                   queue in between finds it active or in the error
                                                   state, and which one is free
Header release and read-index write-back           The read-index write is issued only after the B
                                                   response of every header release it covers
Fetch and header release of one slot               A slot is released only after its fetch returned
                                                   valid, and an INVALID fetch is never released
Completion record and the job's writes             The record is written after the B response of
                                                   every write of the job, continuation included
Completion record and the job's reads              The record (OK, SUSPENDED, ABORTED or an error)
                                                   is written after the last beat of every read
                                                   burst of the job, dropped chain bursts included
Completion record and a waiting barrier's poll     The barrier reads the signal again after the
                                                   record's B response, so it sees the new value
                                                   at the latest on that read
Two passes of one job on the same memory           The reading pass starts after every write of the
                                                   writing pass has its B response
An ended job and the next job on its engines       The next job gets the engines only after the end
                                                   of the first has reached every engine, so none of
                                                   its records, beats or scratchpad lines is dropped
Two jobs writing the same memory                   The order is free, so each byte holds the value
                                                   written by one of the jobs
Job reads of memory written by another job         The order is free unless a barrier or the barrier
                                                   bit orders the two packets
Scratchpad read after write of the same line       The read returns the written data (accesses of a
                                                   bank are performed in grant order)
Two build inserts into one bucket                  Both tuples are kept (in-flight lines forwarded)
Two queues on the AXI4 port                        The order is free
=================================================  ===================================================

15.2 Memory expected of the system
----------------------------------

The memory system must make each aligned 64-byte beat single-copy atomic for
reads and writes. It must accept at least 21 outstanding read bursts with one
ID without waiting for earlier ones to complete, because the chain reader
keeps that many on read ID 3. Software must make the body of a slot visible
before its header, and the signal value 1 visible before it rings the
doorbell. A read
issued after the B response of a write to the same address returns the written
data.

=====================
16. Memory port
=====================

16.1 Bursts
-----------

The AXI4 master issues INCR bursts of 1 to 16 beats of 64 bytes (AxSIZE 6).
Every address is 64-byte aligned and no burst crosses a 4 KiB boundary. Partial
writes use WSTRB. At most 64 read bursts and at most 32 write bursts are
outstanding. W beats follow the order of their AW requests, and the block may
present W beats before the matching AW has been accepted. A response other than
OKAY is an error (section 14). Every transaction carries the PASID of its queue on AxUSER.

16.2 Read IDs
-------------

Read IDs are assigned as listed below. Responses with different IDs may return
in any order, and responses with one ID must return in request order. The
table also gives the most bursts that each ID has outstanding and the bursts
that are kept for it.

========  ===============  ===========  ====  ==========================================================
ARID      Client           Outstanding  Kept  Use
========  ===============  ===========  ====  ==========================================================
0         Packet fetch     16           2     Single-beat slot reads
1         Signal reads     4            2     Barrier signals, at launch and at each poll
2         Job control      4            1     Descriptors, filter programs, continuation records
3         Chain reader     21           1     Hash-join overflow chains, in request order
4 to 63   Bulk             1 per ID     0     Column scans, gathers, record scans and merge refills
========  ===============  ===========  ====  ==========================================================

At most 64 read bursts are outstanding. The kept bursts (four for opw_cmdq,
one for job control and one for the chain reader) are never used by another
client, so a stalled bulk consumer never blocks a control read. At the AR
channel a packet fetch goes ahead of every other read, and control reads go
ahead of bulk reads.

The remaining bursts are shared as follows. Bulk bursts and chain bursts past
the fourth share a pool of 36. A fetch may have up to 16 bursts, and a signal
or job-control ID up to four, without drawing on that pool. A column scan, a
record scan and the row-ID list reads of a gather hold at most 20 bulk IDs,
and each merge refill at most 20.

A gather may hold up to 56 bulk IDs while no merge refill is waiting for one,
because each gathered row in its own line is a one-beat burst and the gather
rate is the IDs held divided by the read latency. Its bursts past 20 are not
counted in the pool of 36. They take the outstanding bursts that the control
IDs have not used, never the kept ones. While a gather holds such bursts, a
packet fetch is therefore issued at once only while fewer than two fetches are
outstanding. A refill that asks for an ID stops the borrowing, and it takes
the IDs that the gather returns. Four bulk IDs are never held by a gather, so
a refill keeps moving while a gather consumer is stalled.

When a job is aborted or ends with an error, its chain issue stops at once,
its queued chain bursts are dropped, and the chain bursts already issued drain
on ID 3 and are dropped. AWID values are chosen by the block, and the memory
may return B responses of different IDs in any order. Writes with the same
AWID must be performed by the memory in issue order. The chain writer of a
hash join uses one AWID and writes each chain line once (section 12.4). Chain
lines at consecutive addresses can leave in one burst of up to 16 beats, and
at most 16 chain bursts are outstanding.

=====================
17. Performance
=====================

The targets below are measured with a memory model of 300 cycles of read
latency and 300 cycles of write-response latency that drops each channel's
ready or valid at random in 5 percent of cycles.

=========================  ==============================================================  ==================
Case                       Workload                                                        Target
=========================  ==============================================================  ==================
Dispatch                   Doorbell write to fetch ARVALID, idle queue                     <= 16 cycles
Sort, run generation       1 Mi records, 8-byte unsigned key, 32 runs of 32 Ki             >= 3.4 records/cycle
Sort, merge                Same job, one merge pass of 32 ways                             >= 3.4 records/cycle
Sort, long keys            Same job with 64-byte string keys, merge pass                   >= 75 % of write port
Join probe, uniform        64 Ki build and 256 Ki probe tuples, 8-byte keys                >= 2.5 probes/cycle
Join probe, skewed         Same with probe keys at Zipf exponent 1.0                       >= 1.5 probes/cycle
Join probe, long keys      64 Ki build and 256 Ki probe tuples, 64-byte string keys that   >= 0.5 probes/cycle
                           share their first 16 bytes, over the cycles of the probe
                           passes
=========================  ==============================================================  ==================

A queue is idle when none of its packets is being fetched, is buffered or is
in flight, and no header release or read-index write-back of it is pending.
The dispatch time is counted from the later of the AW and W handshakes of the
doorbell write to ARVALID of the fetch. The figure holds whenever fewer than 16
packet fetches are in flight and no queue rung at that limit still waits for
its fetch, also while other jobs load the port, and whenever fewer than two are
in flight while a gather holds borrowed read IDs (section 16.2). Queues that
waited at the limit are fetched in turn, about one every two cycles. At 533 MHz one beat a cycle is 34 GB/s in
each direction.
