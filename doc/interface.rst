Tadcaster-NPU interface specification
=====================================

The engine is driven through a ring of 128-byte descriptors in DRAM. Software
writes descriptors, then writes the new ring tail to the doorbell register;
the engine fetches each descriptor in order, runs the job it describes
through its own DMA, scratchpad and array, and reports completion through the
ring head, a status register and an interrupt. This document covers what is
visible at the ports and in the registers. The units behind them are
described in the Tadcaster-NPU microarchitecture document, called the
microarchitecture document below.

Integration
-----------

The engine is the module ``tad_top``. Both builds come from the same sources
and differ only in the include folder that supplies ``tad_build.vh``:
``rtl/include/large`` for 32 channels and a 512 KiB scratchpad, and
``rtl/include/small`` for 16 channels and 128 KiB. The file lists
``rtl/tad_large.f`` and ``rtl/tad_small.f`` name the sources and the folder
of each build.

The RAMs sit behind two wrappers that tile them onto three macros of the
ASAP7 library. Their behavioural models are in ``rtl/macros`` for
simulation, and synthesis takes them as black boxes. An SoC on another
library supplies macros with the same ports, or retargets the wrappers.

==================================  =====================================  =====  =====
macro                               holds                                  large  small
==================================  =====================================  =====  =====
``fakeram7_2048x39``, single port   scratchpad                             64     0
``fakeram7_256x32``, single port    scratchpad                             0      192
``fakeregfile_128x64``, 1R1W        accumulator (40 large, 20 small),      63     33
                                    output buffer (20, 10), DMA write
                                    buffer (3)
==================================  =====================================  =====  =====

Everything runs on ``clk``, with a target of 400 MHz. There is no minimum
frequency, because every time limit of the engine counts cycles. No test of
this release stops the clock. An SoC that gates it does so only with
STATUS.IDLE set, no self-test running and no access in flight on either
port.

Synthesis leaves 30% of the clock period (750 ps at 400 MHz) at every port
for the SoC, on the assumption that the SoC registers both AXI ports on its
own side: an input may arrive that late after the clock edge, and an output
must reach the SoC's register that much before the next edge. No output
depends combinationally on an input: every output comes from flops through
a few gates at most (``irq`` is an AND-OR of IRQ_STATUS and IRQ_ENABLE). Inputs
are not registered on entry, and the 70% left to the engine covers the
logic from each input to its first flop.

Top-level ports
---------------

Every port but ``rst_n`` is synchronous to the rising edge of ``clk``.

==================  =====  =====  ==========================================================
port                dir    width  description
==================  =====  =====  ==========================================================
``clk``             in     1      clock, 400 MHz target
``rst_n``           in     1      asynchronous reset, active low (see Reset and start-up)
``s_axil_awaddr``   in     12     CSR write address, a byte offset
``s_axil_awprot``   in     3      ignored
``s_axil_awvalid``  in     1
``s_axil_awready``  out    1
``s_axil_wdata``    in     32
``s_axil_wstrb``    in     4
``s_axil_wvalid``   in     1
``s_axil_wready``   out    1
``s_axil_bresp``    out    2      always OKAY
``s_axil_bvalid``   out    1
``s_axil_bready``   in     1
``s_axil_araddr``   in     12     CSR read address, a byte offset
``s_axil_arprot``   in     3      ignored
``s_axil_arvalid``  in     1
``s_axil_arready``  out    1
``s_axil_rdata``    out    32
``s_axil_rresp``    out    2      always OKAY
``s_axil_rvalid``   out    1
``s_axil_rready``   in     1
``m_axi_awid``      out    4      always 0
``m_axi_awaddr``    out    40     byte address, a multiple of 16
``m_axi_awlen``     out    8      beats less one, at most 31
``m_axi_awsize``    out    3      always 4 (16-byte beats)
``m_axi_awburst``   out    2      always INCR
``m_axi_awlock``    out    1      always 0
``m_axi_awcache``   out    4      always 0011 (normal, non-cacheable, bufferable)
``m_axi_awprot``    out    3      always 000 (unprivileged, secure, data)
``m_axi_awqos``     out    4      always 0
``m_axi_awvalid``   out    1
``m_axi_awready``   in     1
``m_axi_wdata``     out    128
``m_axi_wstrb``     out    16     all ones, except in the drain of the fatal state
``m_axi_wlast``     out    1      on the beat that AWLEN gives
``m_axi_wvalid``    out    1
``m_axi_wready``    in     1
``m_axi_bid``       in     4      not used
``m_axi_bresp``     in     2      SLVERR and DECERR fail the job
``m_axi_bvalid``    in     1
``m_axi_bready``    out    1      always high
``m_axi_arid``      out    4      0 for data reads, 1 for descriptor fetches
``m_axi_araddr``    out    40     byte address, a multiple of 16
``m_axi_arlen``     out    8      beats less one, at most 31
``m_axi_arsize``    out    3      always 4 (16-byte beats)
``m_axi_arburst``   out    2      always INCR
``m_axi_arlock``    out    1      always 0
``m_axi_arcache``   out    4      always 0011
``m_axi_arprot``    out    3      always 000
``m_axi_arqos``     out    4      always 0
``m_axi_arvalid``   out    1
``m_axi_arready``   in     1
``m_axi_rid``       in     4      1 sends the beat to the descriptor, any other value to data
``m_axi_rdata``     in     128
``m_axi_rresp``     in     2      SLVERR and DECERR fail the job
``m_axi_rlast``     in     1
``m_axi_rvalid``    in     1
``m_axi_rready``    out    1      low while the engine's read buffer of 8 beats is full
``irq``             out    1      level interrupt, high while a pending cause is enabled
``alarm_ce``        out    1      correctable safety alarm, held until cleared in ALARM
``alarm_ue``        out    1      uncorrectable safety alarm, held until cleared in ALARM
==================  =====  =====  ==========================================================

The master issues INCR bursts of 16-byte beats with every byte strobe set,
1 to 32 beats long, that never cross a 4 KiB boundary. A descriptor fetch is
one burst of eight beats from a 128-byte aligned address. Up to 16 read
bursts, descriptor fetches included, and 8 write bursts are outstanding. The
AW of a write burst is issued once all its beats have been read from the
scratchpad, and a write beat is presented only once the AW of its burst has
been accepted or is being presented, so W never runs ahead of AW at the
port. The engine makes no exclusive or locked access and has no AxREGION or
AxUSER signals, so the interconnect ties its own.

Data reads all use ARID 0, so they complete in order. Descriptor fetches use
ARID 1. A descriptor fetch and a data read are never outstanding together,
because the next descriptor is fetched only after the previous job has
ended and the first data read of a job waits for its descriptor check, so an
interconnect that reorders or interleaves read data by ID is compatible.
BID is not looked at, and EXOKAY counts as OKAY. A response that answers no
outstanding burst breaks the AXI protocol and its effect is not defined,
except that STATUS.DRAINED never rises after it.

The accesses are non-cacheable (AxCACHE 0011) and the engine has no snoop
port, so it is not coherent with the processor's caches. The driver cleans
descriptors and input tensors out of the caches before it rings the
doorbell, and invalidates an output region before it reads it, unless the
interconnect makes the port I/O coherent. The writes are also bufferable,
so the last write response of a job, and with it DONE, can come from a
buffer before the data has reached memory. Where the SoC does not order a
processor read behind such a write, the driver issues the SoC's barrier
before it reads the output.

The CSR slave takes AW and W independently and performs the write once it
holds both. Its response comes two cycles after both have been taken, and
the write takes effect in the cycle in which BVALID rises, so a read issued
after the response sees it. Read data comes three cycles after AR. A write
and a read can be in flight at once, and each side handles one access at a
time: AWREADY and WREADY stay low from their handshakes until the B
handshake, and ARREADY from its handshake until the R handshake.

The slave ignores address bits 1:0 and AxPROT, and every response is OKAY.
Unmapped offsets (0x04C, 0x068 to 0x0FC and 0x198 to 0xFFC) and the bits
that no table below defines read as zero and ignore writes, as do writes to
read-only registers. Byte strobes apply to RW fields, so a write with a
strobe low leaves that byte of an RW field as it was. W1C and W1P bits act
on the whole data word whatever the strobes, so a write with every strobe
low still clears or pulses the bits set in WDATA. A RING_TAIL write with
some strobes low rings the doorbell with the merged value.

Reset and start-up
------------------

The engine has one clock and one reset, and both AXI interfaces belong to
them, so no part of the engine can be reset on its own: ``rst_n`` resets all
of it. ``rst_n`` is asserted asynchronously, with or without a running
clock, and clears the flops at once, so it needs no number of clock edges
while low. Its release is synchronized inside the engine by two flops. While
the synchronized reset is asserted the outputs hold these values:

=========  ==================================================================
in reset   outputs
=========  ==================================================================
low        ``s_axil_awready``, ``wready``, ``arready``, ``bvalid``, ``rvalid``
zero       ``s_axil_rdata``, ``bresp``, ``rresp``
low        ``m_axi_awvalid``, ``wvalid``, ``arvalid``
high       ``m_axi_bready``, ``rready``
low        ``irq``, ``alarm_ce``, ``alarm_ue``
=========  ==================================================================

The other ``m_axi`` outputs carry no meaning while their valid is low. The
CSR slave accepts a transfer from the first cycle in which the synchronized
reset is released, two rising edges after ``rst_n`` rises, and a request
presented earlier waits with its valid high. The master starts no burst
before a job runs.

``rst_n`` is the reset of both AXI interfaces, as in AXI. It must be asserted
together with the interconnect and memory behind ``m_axi`` and with the host
behind ``s_axil``, because a burst cut short by reset can be completed by
neither side (a write burst with 12 of 32 beats sent would otherwise be
finished by the next job's data). A reset of the engine alone is allowed
only when no burst is outstanding on ``m_axi``, which STATUS shows in one of
two ways: BUSY and FATAL both clear (with the ring idle or halted, during the
zero-fill or during a self-test), or DRAINED set. Software gets there with an
abort or by waiting for the ring to drain. The host must also have no access
in flight on ``s_axil``, because the reset drops it and its response never
comes.

Reset clears every register to the value in the CSR tables below, empties
every queue, clears the alarms and the fatal state, and disarms error
injection. Neither RAM is cleared by reset itself: after reset the scratchpad
writes zero with valid check bits into every word (2,048 cycles on the large
build, 512 on the small), and jobs are held until that zero-fill has finished
(``STATUS.FILLED``). Every resident tensor is therefore lost in a reset. The
accumulator writes every row once in the same way (256 cycles, well inside
the zero-fill), so a row that lost its write later reads as an uncorrectable
error. The start-up self-test (see Self-test) then runs, and jobs are held
until it has ended too (``STATUS.STDONE``). Within a job the accumulator
buffer is never read before it is written.

STATUS goes through these values after the release:

==================================  ===========================================
phase                               STATUS
==================================  ===========================================
zero-fill                           0x00000001
start-up self-test                  0x00000010, and 0x00000011 between its steps
self-test passed                    0x00000071
self-test failed                    STDONE set and STPASS clear
==================================  ===========================================

A failed self-test does not hold jobs, so the driver checks STPASS before
it starts the ring (see Using the engine).

Descriptor ring and doorbell
----------------------------

The ring is ``RING_SIZE`` descriptors of 128 bytes at ``RING_BASE``
(128-byte aligned). ``RING_HEAD`` (read-only) is the index of the next
descriptor the engine will run and ``RING_TAIL`` is one past the last
descriptor software has written. Both wrap to zero at ``RING_SIZE``. The ring
is empty when head equals tail, so software keeps at most ``RING_SIZE`` - 1
descriptors pending, and a ring of fewer than two descriptors runs nothing.
Writing ``RING_TAIL`` is the doorbell. A tail not below ``RING_SIZE`` is
ignored and rings nothing. The engine runs descriptors from the head until
the head meets the tail, whatever value the tail has, so software moves the
tail only forward over descriptors it has written. A tail moved back behind
the head would make the engine run round the whole ring.

Software changes ``RING_BASE`` and ``RING_SIZE`` only while no job is open
(``STATUS.BUSY`` clear) and either ``CTRL.ENABLE`` is clear or the ring is
halted. The engine does not ignore a write at another time, but it reads
``RING_BASE`` when a fetch starts and ``RING_SIZE`` whenever the head
advances or a tail is written, so such a write can leave the ring
inconsistent. On a halted ring a new ``RING_SIZE`` must also be above both
the head and the tail. A rising ``ENABLE`` puts the head at zero and leaves
the tail alone, so software writes ``RING_TAIL`` to zero before it sets
``ENABLE`` again on a ring it has used.

With ``CTRL.ENABLE`` set, the zero-fill done, no self-test running and the
engine neither halted nor fatal, the engine fetches the descriptor at the
head whenever head and tail differ. A job's descriptor is fetched only after
the previous job has ended, so jobs never overlap. A descriptor is read from
memory each time it is run, and software does not change a descriptor
between the head and the tail except while the ring is halted. When a job
ends, ``LAST_JOB`` and ``LAST_CAUSE`` are updated. When it ends successfully,
the head also advances by one (unless ``ENABLE`` rose while the job was
open, as described below) and ``IRQ_STATUS.DONE`` is set if the descriptor
asked for an interrupt. Clearing ``ENABLE`` only stops the next
fetch. A job that is running, or whose descriptor is being fetched or
checked, runs to its end and reports as usual. To stop a running job,
software writes ``CTRL.ABORT``.

When a job fails (a descriptor check, an AXI error response, an uncorrectable
error, a residue, transport or lockstep mismatch, or a software abort), the
job ends with error status: ``LAST_CAUSE`` holds the cause,
``IRQ_STATUS.ERROR`` is set, the first-error log records the event if it is
empty, and the ring halts with the head left at the failed descriptor, or at
zero if ``ENABLE`` rose while the job was open (``STATUS.HALTED``). Writing ``CTRL.RESUME`` fetches the descriptor at the
head again and runs it, so a driver may rewrite the descriptor first. Writing
``CTRL.SKIP`` advances the head by one, past the failed descriptor, and
leaves the ring halted until ``RESUME``. A failed descriptor is therefore
never skipped silently, and a driver can always get past a descriptor with
an illegal field. Both bits act only while the ring is halted and are
ignored at any other time, including while the failed job still drains its
abort. SKIP does not look at the tail: a second SKIP with the head already at
the tail moves the head past it. In the fatal state RESUME clears HALTED,
but no job runs until reset.

When causes meet in one cycle, a safety abort wins over a read error, then a
write error, a descriptor read error, a software abort and a check failure.
An error response of a data transfer meets the others in the cycle after its
handshake at ``m_axi`` (see Descriptor checks). An abort during a descriptor
fetch waits for the last beat and ends the job with ABORT. A rising
``ENABLE`` resets the head even in the cycle a job ends, and does not clear
HALTED. The fatal state ends the running job at once (see Fatal state) and
keeps new jobs from starting.

A job that is open (``STATUS.BUSY``) when ``ENABLE`` rises runs to its end
as usual, but its end leaves the head where the rise put it, at zero, whether
the job passes or fails. ``LAST_JOB.INDEX`` still gives the index the job was
fetched from. For example, with descriptor 3 of a ring of four running,
software writes CTRL 0, RING_TAIL 0 and CTRL 1. When the job ends,
``LAST_JOB.INDEX`` is 3, ``RING_HEAD`` stays 0 and, with the tail at 0,
nothing more is fetched.

The descriptor check reports in a single cycle, 30 to 334 cycles after the
cycle in which the last descriptor beat is taken at ``m_axi``. It takes 30
cycles plus the bit lengths of the 19 multipliers it forms from the
descriptor's sizes, strides and counts (a multiplier of zero adds nothing),
so a descriptor whose multiplied fields are all zero reports after exactly
30 cycles. A CTRL write reaches the engine in the cycle in which its BVALID
rises, two cycles after its AW and W have both been taken. An abort that
reaches the engine in any cycle from the first descriptor beat up to and
including the cycle of the report ends the job with ABORT and ``ERR_ADDR``
zero, whatever the check would have found: in the cycle of the report it
wins by the order above, and before it the abort drops the check. An abort
after a failed check leaves the job with the check's cause, and an abort
after a passed check ends the running job with ABORT. For example, a
descriptor with an illegal opcode and every other field zero ends with ABORT
when the handshakes of the ``CTRL.ABORT`` write are taken 28 cycles after
its last beat, and with OPCODE when they are taken 29 cycles after it.

Job end waits for the safety checks of the job. A job that passes ends only
after its last write response has returned (or, with resident output, its
last write-back has been committed) and a further 16 cycles have passed.
The longest latency from a datapath fault or a lockstep mismatch to its
abort request is shorter than that (a lockstep comparator raises the abort
request four cycles after the outputs of a pair differ). An alarm in that
window fails the job, so the log and the interrupt name the job that was
running. A failed job has no such window and ends once its abort has
drained. IRQ_STATUS.ERROR is then set, and ``irq`` rises where ERROR is
enabled. A drain lasts at least 77 cycles from the handshake of the failing
response, or 76 cycles from the rise of BVALID on a ``CTRL.ABORT`` write, to
the first cycle with ``irq`` high. It lasts one cycle more when the job
issues a row in the cycle in which the abort stops the issue, as a GEMM does
in the middle of a tile. The drain also waits for every burst already
issued, and ``irq`` rises 4 cycles after the handshake of the last response,
or 5 cycles after it when that response belongs to the transfer whose error
response failed the job (see Errors during a job), if that is later. For
example, a COPY of one 256-byte line from DRAM whose last beat answers
SLVERR raises ``irq`` 77 cycles after that beat, and one whose last response
comes 73 cycles after the failing one raises it 78 cycles after the failing
one (``make test``, test ``abort_end_cycles``). The watchdog bounds how late
that response may come (see Fatal state).

Descriptor format
-----------------

A descriptor is 32 little-endian 32-bit words.

=====  ===========  ==========================================================
word   bits         field
=====  ===========  ==========================================================
0      7:0          opcode: 1 GEMM, 2 CONV, 3 DWCONV, 4 ELTWISE, 5 COPY
0      8            interrupt on completion
0      31:16        tag, reported in ``LAST_JOB``
1      3:0          A format
1      7:4          B format
1      11:8         output format
1      12           A signed (integer formats)
1      13           B signed
1      14           output signed
1      15           saturate float conversion (else overflow gives infinity)
1      17:16        activation: 0 none, 1 ReLU, 2 clamp (3 is reserved and acts as 0)
1      22:20        element-wise operation: 0 add, 1 subtract, 2 multiply, 3 max, 4 min
2-3    39:0         A address (word 3 bits 7:0 are address bits 39:32)
3      8            A resident in the scratchpad (address is a scratchpad byte address)
4-5                 B address and resident bit, as for A
6-7                 C (output) address and resident bit, as for A
8      15:0         input height (GEMM: M)
8      31:16        input width (GEMM: ignored, taken as 1)
9      15:0         input channels (GEMM: K)
9      31:16        output channels N (ELTWISE: ignored, taken as C)
10     15:0         output height (GEMM: ignored, taken as M)
10     31:16        output width (GEMM: ignored, taken as 1)
11     3:0/7:4      kernel height, kernel width
11     11:8/15:12   stride height, stride width
11     19:16/23:20  dilation height, dilation width
11     27:24        padding top
11     31:28        padding left
12     3:0          padding bottom
12     7:4          padding right
12     15:8         pad value (input zero point; float jobs ignore it and pad with +0)
12     24:16        tile height in output rows (GEMM: pixels per tile)
13     31:0         A pixel stride in bytes (GEMM: A row stride; COPY: source line stride)
14     31:0         A line stride in bytes (GEMM: ignored; COPY: source plane stride)
15     31:0         C pixel stride in bytes (GEMM: C row stride; COPY: destination line stride)
16     31:0         C line stride in bytes (GEMM: ignored; COPY: destination plane stride)
17     19:0         A staging region, scratchpad byte address of slot 0
18     19:0         A slot size in bytes (slot 1 follows slot 0)
19-20  19:0         B staging region and slot size
21-22  19:0         C staging region and slot size
23     7:0          output zero point
23     23:16        clamp minimum
23     31:24        clamp maximum
24     15:0         element-wise scale of A (unsigned 16 bits)
24     31:16        element-wise scale of B
25     7:0          element-wise zero point of A
25     15:8         element-wise zero point of B
25     23:16        element-wise shift (values above 47 act as 47)
26     23:0         COPY bytes per line
27     15:0         COPY lines
27     31:16        COPY planes
28     15:0         K passes per B run (0: a whole channel group per run)
=====  ===========  ==========================================================

A job type reads only the words and fields marked in the table below.
Every other field is ignored whatever it holds, and so are the bits that no
field names (word 0 bits 15:9 or word 12 bits 31:25, for example) and
words 29 to 31, which are reserved. Software writes them as zero. The
signed bits have no effect on float inputs and outputs, and the output
signed bit none on INT32 output. A resident address is a scratchpad byte
address, and a bit set at or above the scratchpad size fails RANGE.

=======================================  ====  ====  ======  =======  ====
words and fields                         GEMM  CONV  DWCONV  ELTWISE  COPY
=======================================  ====  ====  ======  =======  ====
0                                        yes   yes   yes     yes      yes
1, but the element-wise operation        yes   yes   yes     yes      no
1, element-wise operation                no    no    no      yes      no
2 to 3 (A) and 6 to 7 (C)                yes   yes   yes     yes      yes
4 to 5 (B)                               yes   yes   yes     yes      no
8 input height, 9 input channels         yes   yes   yes     yes      no
8 input width                            no    yes   yes     yes      no
9 output channels                        yes   yes   yes     no       no
10, 11, and 12 bits 15:0                 no    yes   yes     no       no
12 tile height                           yes   yes   yes     yes      no
13 and 15                                yes   yes   yes     yes      yes
14 and 16                                no    yes   yes     yes      yes
17 to 22, for each tensor in DRAM        yes   yes   yes     yes      no
23                                       yes   yes   yes     yes      no
24 to 25                                 no    no    no      yes      no
26 to 27                                 no    no    no      no       yes
28                                       yes   yes   no      no       no
=======================================  ====  ====  ======  =======  ====

The bit positions are given once more as macros in the register header
``sw/tad_regs.h``.

Data formats
------------

========  =====  =========================================================
code      name   element
========  =====  =========================================================
0         INT4   4-bit integer, two per byte, element 2i in bits 3:0
1         INT8   8-bit integer
2         E4M3   FP8, 4 exponent bits (bias 7), 3 mantissa bits, no infinity
3         E5M2   FP8, 5 exponent bits (bias 15), 2 mantissa bits
4         BF16   bfloat16
5         FP16   IEEE binary16
6         INT32  32-bit integer (output and bias only)
7         FP32   IEEE binary32 (output and bias only)
========  =====  =========================================================

A and B must pair as INT4 with INT4, INT8 with INT8 (each signed or unsigned),
or the same float format (E4M3, E5M2, BF16 or FP16). Integer inputs give
INT4, INT8 or INT32 outputs; float inputs give BF16, FP16, E4M3, E5M2 or FP32
outputs.

FP8 elements take one byte each, like INT8. BF16 and FP16 elements take two
little-endian bytes, so element ``2i`` of a 32-bit word is in bits 15:0 and a
32-byte chunk holds 16 of them. The element size ``size`` below is half a
byte for INT4, one byte for INT8 and FP8, two bytes for BF16 and FP16 and four
bytes for INT32 and FP32.

Tensor layout and alignment
---------------------------

Activations are NHWC. A pixel holds its channels contiguously, padded to a
multiple of 32 bytes (one A row), so a pixel of C channels takes
``32 x ceil(C x size / 32)`` bytes and each 32-byte piece is a channel chunk. The
pixel stride and line stride are given by the descriptor and are at least the
padded pixel size and ``width x pixel stride``. Neither minimum is checked,
apart from the DRAM output pixel stride, which must equal the padded output
pixel (see Tiling). Each pixel is read from its own address, so input pixels closer than that
share bytes, and output pixels closer than that overlap, which leaves the
shared bytes in an undefined mix (see Concurrent requests).

Weights are stored per channel group of ``TAD_CHANNELS`` output channels (32
on the large build, 16 on the small). Group ``g`` holds, for each of its
channels in order, ``Kb`` bytes of weights in kernel-row, kernel-column,
channel order (OHWI with K contiguous, where
``Kb = kh x kw x 32 x ceil(C x size / 32)``), followed by the group's
parameter block of ``TAD_CHANNELS`` x 8 bytes. Groups follow each other
without gaps. Output channels beyond N in the last group must be present,
and their outputs are written as zero. For GEMM, K plays the role of C with
a 1x1 kernel.

A channel's parameters are 8 little-endian bytes: bias (INT32, or FP32 for
float jobs) in bytes 0-3, requantization scale (unsigned 16 bits) in bytes
4-5, shift (bits 5:0, values above 47 act as 47) in byte 6, and byte 7
reserved.

The output of channel group ``g`` occupies bytes ``g x G`` onward of each
output pixel, where ``G = TAD_CHANNELS x size`` and size is the output element
size: half a byte for INT4, one byte for INT8, E4M3 and E5M2, two for BF16 and
FP16, and four for INT32 and FP32. The padded output pixel is every group of the
layer, ``ceil(N / TAD_CHANNELS) x G`` bytes, rounded up to a multiple of 32
bytes. It is always written whole: channels at or beyond N are written as
zero, and so are the bytes after the last group up to the end of its 32-byte
row. For example, INT8 output with N = 16 on the small build has G = 16 and a
32-byte padded pixel whose bytes 16 to 31 are zero; INT32 output with N = 5 on
the large build has G = 128 and a 128-byte padded pixel. The output pixel
stride is a multiple of 32 bytes and at least the padded pixel.

Scratchpad addresses, strides and sizes are multiples of 32 bytes. DRAM
addresses, strides and COPY line lengths are multiples of 16 bytes. A region
lies wholly inside the scratchpad, and a DRAM region ends below 2^40, which
is not checked. A COPY line of an odd multiple of 16 bytes into the
scratchpad leaves the second half of its last 32-byte row as it was.

Job types
---------

GEMM computes ``C[m][n] = post(bias[n] + sum over k of A[m][k] x B[n][k])``
for ``m`` below M and ``n`` below N, with ``post`` the requantization or
conversion below. It runs as a 1x1 convolution of an M x 1 image.

CONV is a 2-D convolution. Output pixel ``(oh, ow)`` of channel ``n`` is the
sum over kernel taps ``(kr, kc)`` and input channels ``c`` of
``A[ih][iw][c] x B[n][kr][kc][c]``, with ``ih = oh x sh - pt + kr x dh`` and
``iw = ow x sw - pl + kc x dw``. A tap outside the input reads the pad value
in every channel (for INT4 input, bits 3:0 of the pad value; for float
input, +0). Elements of a chunk beyond the channel count C, and weights
beyond K, are read as zero whatever the memory holds, so a stale NaN pattern
in a pixel's padding bytes never reaches the sum. The
descriptor gives the output size; the bottom and right
padding only bound it (``(out_h - 1) x sh + (kh - 1) x dh + 1`` must not exceed
``in_h + pt + pb``, and likewise for the width).

DWCONV is a depthwise convolution: output channel ``n`` uses only input
channel ``n``, with the same geometry as CONV (stride, padding with the pad
value, dilation). A and B are INT8 (each signed or unsigned), the sum is
INT32 and wraps on overflow, and the output is INT4, INT8 or INT32 through
the integer post-processing below. The output channel count N must equal
the input channel count C, and the kernel has at most 32 taps
(``kh x kw <= 32``). A channel's weights are ``kh x kw`` bytes in
kernel-row, kernel-column order, padded to 32 bytes, so tap ``kr x kw + kc``
is byte ``kr x kw + kc`` of the channel's 32-byte weight row. Group ``g``
holds the weight rows of its ``TAD_CHANNELS`` channels in order, followed by
its parameter block, as for CONV with ``Kb = 32``. The bias seeds the sum,
and the scale and shift requantize it. A 3x3 depthwise layer of 40 channels
on the large build, for example, has two groups of 32 x 40 bytes each, and
channels 40 to 63 of the second group must be present in memory but are
written as zero.

ELTWISE combines two INT8 tensors A and B of the same shape, element by
element. The input height, width and channel count are words 8 and 9, the
output has the same shape (words 10 and 11 are ignored, and N is taken as
C), and B is read with the pixel and line strides of A. Each element is
computed as

.. code-block:: text

   x_a = sa * (a - za)
   x_b = sb * (b - zb)
   r   = x_a + x_b, x_a - x_b, x_a * x_b, max(x_a, x_b) or min(x_a, x_b)
   y   = sat(((r + 2^(h-1)) >> h) + zp)      (h > 0, arithmetic shift)
   y   = sat(r + zp)                          (h = 0)

where ``a`` and ``b`` are read with the signedness of their format and
``za`` and ``zb`` as signed 8-bit values for signed inputs and unsigned
ones otherwise. ``sa`` and ``sb`` are the unsigned 16-bit scales. ``r``
keeps the low 32 bits of the exact result, as two's complement, which
matters only for the product. ``h`` is the element-wise shift, ``zp`` the
output zero point and ``sat`` the saturation to the output format, as in
the integer post-processing below, and the activation follows. INT32
output passes ``r`` (ReLU gives ``max(r, 0)``). For example, with signed
inputs, ``sa = sb = 1``, ``za = zb = 0``, h = 0 and the add operation, a = 100
and b = 60 give 127 in signed INT8 output and 160 in unsigned. The output
may be written over input A, at the same address and with the same strides,
when A is resident, or in DRAM with INT8 output (whose padded pixel is the
same size as A's). A failed in-place job must not be resumed once it has
written output, because the tiles it wrote no longer hold its input, so
software restores A and runs the job again. Nothing tells software whether
output was written, so it restores A after every failure of an in-place job
other than a descriptor check or DESC_RD, which end before any transfer.

COPY moves ``planes x lines x bytes-per-line`` between DRAM and the
scratchpad with the four strides of words 13 to 16. The source is the A
address and the destination the C address; exactly one of them is resident.

Tiling
------

The engine splits a layer into tiles of whole output rows (GEMM: pixels) of
at most 256 pixels, from the descriptor's tile height; the last tile is the
remainder. Each tile runs every channel group in turn, each group as runs of
K passes. A pass is one kernel tap and one 32-byte channel chunk.

A resident tensor is used in place. A tensor in DRAM moves through its
staging region of two slots. The A slot must hold the input band of one tile,
which is every input row its output rows reach, for every pixel of those rows
at the padded pixel size. A tile whose output rows reach only padding rows
loads input row 0 as a band of one row, which its taps do not use, so no read
of A in DRAM leaves the input tensor. The B slot must hold one run: ``TAD_CHANNELS x 32``
bytes per pass of the run plus the parameter block. B in DRAM is loaded
once per job when one B slot, half the staging region, holds every group of
the layer together: ``ceil(N / TAD_CHANNELS)`` groups, each its weights and
its parameter block, must fit in the B slot field. This is the only rule for
it, and it applies to GEMM, CONV and DWCONV. Otherwise groups (or runs of a
group) stream through the two slots and are reloaded for every tile, even
when each group fits in a slot on its own. A group that streams loads its
parameter block once per tile, with its first run. A K run lets layers with very long K (a 3x3 convolution of 512 INT8
channels on the small build, for example) run with slots far smaller than a
group. The C slot must hold one tile at the padded output pixel size. A C
tile in DRAM is written as lines of whole output rows, so its DRAM pixel
stride must equal the padded output pixel size.

A DWCONV tile runs, for each channel group, one pass per kernel tap over
the group's own 32-byte chunk of every input pixel (on the small build, two
groups share a chunk). Its B slot holds the group's weight rows and
parameter block, and it is never split into K runs. An ELTWISE tile runs two
passes for each group, the first over the group's chunk of A and the second
over the same chunk of B. B in DRAM moves through its staging region like
A, one band per tile.

A pass issues one row for every output pixel of its tile, ``T x out_w``
rows where ``T`` is the tile's rows (GEMM: ``T`` rows), and the last tile of
a layer can be shorter. The sizes that the checks require of the slots are
given in Descriptor checks.

Rows are issued at one per cycle when the operands are resident. A pass
keeps that rate only when it has at least
``TAD_ARRAY_OUT + TAD_CHANNELS + 6`` rows, 105 on the large build and 89 on
the small, where ``TAD_ARRAY_OUT`` (67) is the number of cycles from the
issue of a row to its result at the array output. This is because a B half
is reloaded only after the pass before the previous one has left the array,
and a depthwise pass loads its tap weights in the same way. A weight read
that meets an operand read (or an output write) on its bank pair during the
reload waits for it, so the pass needs one row more for each such read.
Shorter passes give the same results but stall (see the microarchitecture
document, Minimum full-rate pass length). An element-wise output row needs
two rows, one of A and one of B, so an element-wise job writes at most one
output row every two cycles.

Post-processing
---------------

Integer jobs requantize each INT32 sum ``x`` with the channel's scale ``S``
and shift ``h`` and the output zero point ``zp``:
``y = sat(((x x S + 2^(h-1)) >> h) + zp)``, with an arithmetic shift and no
rounding term when ``h`` is 0. The product, the rounding add and the shift
are exact, so no intermediate value wraps. ``sat`` saturates to the output
format and signedness. ReLU then gives ``max(y, zp)`` and clamp gives
``min(max(y, cmin), cmax)``, where ``zp``, ``cmin`` and ``cmax`` are the
8-bit fields of word 23, read as signed for signed output and as unsigned
otherwise. With INT4 output, ``zp`` and the clamp bounds must lie in the
INT4 range of the output's signedness (-8 to 7, or 0 to 15), and other
values give an undefined output. INT32 output passes ``x`` unchanged,
ReLU gives ``max(x, 0)`` and clamp does not apply. The element-wise formula
in Job types is computed the same way.

Float jobs seed the first K pass with the channel's FP32 bias and ignore the
scale, shift and zero points. The activation acts on the FP32 sum ``x``:
ReLU gives ``x`` for ``x > 0`` and +0 otherwise, and clamp gives
``min(max(x, cmin), cmax)`` with ``cmin`` and ``cmax`` the signed 8-bit
integers of word 23 taken as exact values (clamp 0 to 6 gives ReLU6). The
comparisons take -0 and +0 as equal, so a zero sum within the bounds keeps
its sign (clamp 0 to 6 gives -0 for a sum of -0). A NaN passes both
unchanged.

The result is then converted to the output format with rounding to nearest
even, as IEEE 754 converts between binary formats, so a value below the
output's normal range becomes a subnormal of that format or zero. FP32 output
passes the result unchanged, infinities included, whatever the saturate bit.
For the narrower formats, with the saturate bit set, a value whose rounded
magnitude is beyond the format's largest finite number, and an infinity,
become that number with the sign kept; otherwise they become infinity. E4M3
has no infinity and always saturates (largest finite 448). NaN stays NaN, in
the format's canonical code:

======  =============  ==============  ===========
format  largest        infinity        NaN
======  =============  ==============  ===========
BF16    0x7F7F         0x7F80          0x7FC0
FP16    0x7BFF         0x7C00          0x7E00
E4M3    0x7E (448)     none            0x7F
E5M2    0x7B (57344)   0x7C            0x7E
FP32    0x7F7FFFFF     0x7F800000      0x7FC00000
======  =============  ==============  ===========

Channels at or beyond N are written as +0 (all bits zero) in every format.

Descriptor checks
-----------------

A job is checked before any transfer starts. The first failing check, in the
order below, ends the job with its cause and the ring halts.

=====  ============  =====================================================
cause  name          condition
=====  ============  =====================================================
1      OPCODE        opcode not one of the five job types
2      FORMAT        A and B formats do not pair, or the output format does not match them
3      ALIGN         a scratchpad address, stride or size is not a multiple of 32 bytes, or a DRAM address, stride or COPY line length is not a multiple of 16 bytes
4      RANGE         a resident tensor or staging region reaches past the scratchpad
5      SHAPE         a size is zero, a kernel, stride or dilation is zero, the tile field is over 256, the tile has more than 256 output pixels (the accumulator's rows in both builds), the output does not fit the input and padding, a slot is too small, or a DRAM output pixel stride differs from the padded pixel size
6      UNSUPPORTED   a COPY with both sides resident or both in DRAM
=====  ============  =====================================================

The checks look only at the fields the job type uses. COPY has no format
check, and its only SHAPE condition is a zero line length, line count or
plane count. DWCONV and ELTWISE fail FORMAT unless A and B are INT8 and the output
is INT4, INT8 or INT32; an element-wise operation above 4 fails OPCODE.
DWCONV fails SHAPE when N differs from C or the kernel has more than 32 taps;
its B slot needs ``TAD_CHANNELS x 40`` bytes. ELTWISE checks B as it checks
A (alignment, range and, in DRAM, a B slot that holds the input band of one
tile). B is read with A's strides, so they must also meet B's alignment: a
resident B needs them to be multiples of 32 bytes even when A is in DRAM.
DWCONV ignores the element-wise operation and the K run field. A staging
region always counts as two slots, and a region may end exactly at the end
of the scratchpad. The tile is the smaller of the tile
field and the output height (GEMM: M); a tile field of zero or over 256
fails SHAPE. A
streamed B slot needs ``TAD_CHANNELS x (32 R + 8)`` bytes for a run of R
passes; R of zero, or at least the pass count, is a whole group. More than
65,535 passes or 4,095 channel chunks per pixel fail SHAPE, and so does an
A band in DRAM of more than 65,535 pixels. Whether B is loaded once is
decided by the rule in Tiling and is never a check failure. The engine does
not say which condition of a cause failed. Every condition is given here, so
a driver can evaluate them itself.

RANGE and the slot sizes of SHAPE use the sizes below. ``P_A`` is the padded
input pixel and ``P_C`` the padded output pixel (see Tensor layout and
alignment), ``T`` the tile's rows (GEMM: pixels), ``G`` the number of
channel groups ``ceil(N / TAD_CHANNELS)`` and ``Kb`` the weight bytes of one
channel (32 for DWCONV). Strides are those of the descriptor, and GEMM takes
``in_w`` and ``out_w`` as 1, its kernel as 1x1 and its line strides as its
pixel strides.

=====================================  ===========================================================
region                                 bytes from its start
=====================================  ===========================================================
resident A                             ``(in_h - 1) x A line + (in_w - 1) x A pixel + P_A``
resident B (GEMM, CONV, DWCONV)        ``G x TAD_CHANNELS x (Kb + 8)``
resident B (ELTWISE)                   as resident A, from the B address
resident C                             ``(out_h - 1) x C line + (out_w - 1) x C pixel + P_C``
resident side of a COPY                ``(planes - 1) x plane stride + (lines - 1) x line stride + bytes per line``
staging region                         ``2 x slot size``
A slot, and B slot of ELTWISE          ``min((T - 1) x sh + (kh - 1) x dh + 1, in_h) x in_w x P_A``
B slot (GEMM, CONV)                    ``TAD_CHANNELS x (32 R + 8)``, for a run of ``R`` passes
B slot (DWCONV)                        ``TAD_CHANNELS x 40``
C slot                                 ``T x out_w x P_C``
=====================================  ===========================================================

In the resident regions a height, width, line count or plane count of
zero counts as one, so a resident A with an input height of 0 is checked
as one input row. Such a region can still fail RANGE, which is checked
before SHAPE. The band of an A slot counts the input rows that a
full tile reaches, without padding rows, and every tile is checked as a
full one.

Errors during a job use the remaining causes:

=====  ============  =====================================================
cause  name          event
=====  ============  =====================================================
7      RD_SLVERR     SLVERR on a data read
8      RD_DECERR     DECERR on a data read
9      WR_SLVERR     SLVERR on a write
10     WR_DECERR     DECERR on a write
11     ECC_UE        uncorrectable ECC error in the scratchpad or accumulator, a word read from a wrong address or a lost accumulator write included (see ECC error injection)
12     RESIDUE       residue mismatch of an arithmetic check: an integer stage sum, a float significand product, the accumulator read-modify-write, a requantization product, or an element lane product, sum or difference
13     TRANSPORT     transport residue mismatch of a word in flight (the row, byte, weight and seed checks of the element lanes included), a stage A word that fails its parity, float bypass flags that disagree with their word, a row address parity mismatch at the accumulator write or the post-processor output buffer, a stage valid, B half or accumulator enable that differs from the row sideband, a row sideband control bit that fails its parity, or a parity or valid mismatch of the operand stager's command queue or lane buses
14     LOCKSTEP      lockstep comparator mismatch, a DMA ``wlast`` that does not fall on the last beat of its burst, a job flag of the command processor that differs from its duplicate, or a parity mismatch of the descriptor check results held for the running job
15     ABORT         software abort
16     DESC_RD       error response on a descriptor fetch
17     WATCHDOG      abort pending past its watchdog (the engine is then fatal)
=====  ============  =====================================================

After the first error response of a job the DMA issues no new data burst,
takes every beat and response of the bursts already issued, and the job
ends with that error's cause. The job records the error as its failure in
the cycle after the response's handshake at ``m_axi`` (RVALID and RREADY, or
BVALID and BREADY), so the abort is pending from the cycle after that (see
Fatal state) and an abort or error that comes later leaves the cause as it
is. The job then drains like any abort (``STATUS.ABORTING``) and ends once
every burst already issued has completed (see Descriptor ring and doorbell),
or earlier when the watchdog makes the engine fatal (see Fatal state).

The cause is DECERR if any response of the failing transfer, from the first
failing one to the last, was DECERR, and SLVERR otherwise. Each R beat has
a response of its own, and a write burst has one. A transfer is the set of
bursts that the engine issues for one of the following:

- a COPY, with all its planes and lines;
- the A band of a tile, and the B band of an ELTWISE tile;
- a B loaded once, which comes as two transfers when A streams and B has
  more than one group (the first group, then the others);
- a run of a streamed B, with the group's parameter block when the run is
  the whole group (after a shorter run, the parameter block that comes with
  the group's first run of each tile is a transfer of its own);
- a C tile written to DRAM.

A DECERR of a later transfer does not count, even when its burst was issued
before the failing response. For example, a COPY of two planes of two lines
whose first line answers SLVERR on one beat and whose last line answers
DECERR on another ends with RD_DECERR. A GEMM whose B, loaded once, answers
SLVERR on its last beat, and whose A band answers DECERR on its first,
ends with RD_SLVERR.

Control and status registers
----------------------------

All registers are 32 bits wide. Access types are RO (read only), RW, W1C
(write one to clear) and W1P (write one to pulse, reads as zero).

=======  ==============  ======  ==========================================
offset   name            access  reset value
=======  ==============  ======  ==========================================
0x000    ID              RO      0x54414430 (``TAD0`` in ASCII)
0x004    BUILD           RO      0x18020020 large, 0x18008010 small
0x008    CTRL            RW/W1P  0
0x00C    STATUS          RO      0x00000001 (see Reset and start-up)
0x010    RING_BASE_LO    RW      0
0x014    RING_BASE_HI    RW      0
0x018    RING_SIZE       RW      0
0x01C    RING_HEAD       RO      0
0x020    RING_TAIL       RW      0
0x024    IRQ_STATUS      W1C     0
0x028    IRQ_ENABLE      RW      0
0x02C    LAST_JOB        RO      0
0x030    ERR_INFO        RO/W1C  0
0x034    ERR_ADDR_LO     RO      0
0x038    ERR_ADDR_HI     RO      0
0x03C    ERR_DETAIL      RO      0
0x040    ALARM           W1C     0
0x044    LAST_CAUSE      RO      0
0x048    SELFTEST_FIRED  RO      0
0x050    INJ_CTRL        RW      0
0x054    INJ_ADDR        RW      0
0x058    SCRUB_CTRL      RW      0
0x05C    SCRUB_ROW       RO      0
0x060    SCRUB_SWEEPS    RO      0
0x064    SCRUB_UE        RO/W1C  0
0x100    counters        RO      0, 19 counters of 64 bits
=======  ==============  ======  ==========================================

The bits of CTRL are:

====  ========  ======  ====================================================
bit   name      access  function
====  ========  ======  ====================================================
0     ENABLE    RW      run jobs from the ring; a rising write resets the head to zero
1     ABORT     W1P     abort the open job (no effect when none is open)
2     RESUME    W1P     while halted, leave the halted state and run the descriptor at the head
3     SKIP      W1P     while halted, advance the head by one
4     SELFTEST  W1P     start the self-test; ignored while a job is open (STATUS.BUSY), during the zero-fill and during a self-test
5     CNTCLR    W1P     clear every counter
====  ========  ======  ====================================================

Every CTRL write sets ENABLE from its bit 0 (when strobe 0 is set), so a
write of a pulse bit carries ENABLE as well to keep the ring running: abort
with 0x3 and resume with 0x5, for example. A write of 0x4 alone would clear
ENABLE, and the next write of ENABLE would then put the head at zero. CTRL
reads back ENABLE alone. The bits of one write act in the same cycle, each
in the state the engine is in at that time. A rising ENABLE puts the head at
zero and overrides SKIP, RESUME and SKIP act only on a halted ring, ABORT
acts only on an open job, and SELFTEST starts only with no job open and
holds off a fetch that would start in that cycle. For example, 0x5 written
to a halted ring whose ENABLE was clear restarts it at index zero.

The fields of the other registers are below. ALARM and SELFTEST_FIRED
have tables of their own (see Alarms and Self-test).

============  ======  =========  ========================================
register      bits    field      meaning
============  ======  =========  ========================================
BUILD         7:0     CHANNELS   channels per group, 32 large or 16 small
BUILD         23:8    SPM_KIB    scratchpad size in KiB, 512 large or 128 small
BUILD         27:24   STAGE_LAT  stage latency in cycles, 8 in both builds
BUILD         28      SCRUB      the engine has the background scrub (see Background scrubbing), 1 in both builds
STATUS        0       IDLE       no job open, and the DMA, operand stager and post-processor idle (low while a self-test moves rows)
STATUS        1       BUSY       a job is open, from the start of its fetch to its end report, with its end window and abort
STATUS        2       HALTED     the ring is halted, from a failed job until RESUME
STATUS        3       FATAL      the engine is fatal (see Fatal state)
STATUS        4       FILLED     the zero-fill is done
STATUS        5       STDONE     the last self-test has ended, low from reset until the start-up self-test ends and while a self-test runs
STATUS        6       STPASS     the last self-test passed, valid while STDONE is set
STATUS        7       ABORTING   an abort is being drained (not while it still waits for a descriptor beat)
STATUS        8       DRAINED    fatal, and every burst accepted on ``m_axi`` has completed
RING_BASE_LO  31:7    BASE       ring address bits 31:7 (bits 6:0 read as zero)
RING_BASE_HI  7:0     BASE       ring address bits 39:32
RING_SIZE     15:0    SIZE       descriptors in the ring
RING_HEAD     15:0    HEAD       index of the next descriptor to run
RING_TAIL     15:0    TAIL       one past the last descriptor written, and a write of a value not below RING_SIZE is ignored
IRQ_STATUS    0       DONE       a job whose descriptor asks for an interrupt ended successfully
IRQ_STATUS    1       ERROR      a job ended with an error
IRQ_STATUS    2       ALARM_CE   ``alarm_ce`` rose
IRQ_STATUS    3       ALARM_UE   ``alarm_ue`` rose
IRQ_STATUS    4       FATAL      the engine became fatal
IRQ_STATUS    5       STDONE     a self-test started by ``CTRL.SELFTEST`` ended, pass or fail
IRQ_STATUS    6       SCRUB_UE   the scrub reported an uncorrectable word
IRQ_ENABLE    6:0                enable of the IRQ_STATUS bit of the same position
LAST_JOB      15:0    INDEX      ring index the last job that ended was fetched from
LAST_JOB      31:16   TAG        its tag
LAST_CAUSE    4:0     CAUSE      cause of the last job that ended, zero for success
ERR_INFO      4:0     CAUSE      cause of the logged error
ERR_INFO      8       VALID      the log holds an error (W1C, which clears OVERFLOW too and leaves the other fields as they were)
ERR_INFO      9       OVERFLOW   a later error arrived while VALID was set (writing it alone does nothing)
ERR_INFO      31:16   INDEX      ring index of the job that was running, or the ring head when no job was open
ERR_ADDR_LO   31:0    ADDR       bits 31:0 of the logged address (see Error log)
ERR_ADDR_HI   7:0     ADDR       bits 39:32 of the logged address
ERR_DETAIL    7:0     DETAIL     ECC syndrome or AXI response of the logged error
INJ_CTRL      0       ARM        inject into the next write to the target word, then clear
INJ_CTRL      1       TARGET     0 scratchpad, 1 accumulator
INJ_CTRL      2       DOUBLE     flip BIT1 as well as BIT0
INJ_CTRL      14:8    BIT0       first code bit to flip
INJ_CTRL      22:16   BIT1       second code bit to flip
INJ_ADDR      31:0    ADDR       target word (see ECC error injection)
SCRUB_CTRL    0       ENABLE     run the background scrub
SCRUB_CTRL    31:16   INTERVAL   fewest cycles from one scrub read to the next, 0 acting as 1
SCRUB_ROW     15:0    NEXT       the 32-byte row that the scrub reads next
SCRUB_SWEEPS  31:0    COUNT      sweeps completed, wrapping at 2^32 and cleared by reset only (CTRL.CNTCLR leaves it)
SCRUB_UE      18:0    ADDR       byte address of the first word that the scrub reported since VALID was cleared (bits 2:0 read as zero)
SCRUB_UE      30      FULL       the table of reported words is full
SCRUB_UE      31      VALID      ADDR holds a report (W1C, which leaves ADDR as it was)
============  ======  =========  ========================================

There is no revision field, and ID reads the same in both builds. STATUS
reads as follows outside the start-up:

==========================================  ====  ====  ======  ========
state                                       IDLE  BUSY  HALTED  ABORTING
==========================================  ====  ====  ======  ========
ring empty, or ENABLE clear                 1     0     0       0
descriptor fetched or checked, job running  0     1     0       0
end window of a job                         0     1     0       0
abort waiting for a descriptor beat         0     1     0       0
abort drain                                 0     1     0       1
halted after a failed job                   1     0     1       0
==========================================  ====  ====  ======  ========

A self-test clears IDLE while it moves rows and leaves the other three
bits as they were.

Every register but RING_BASE_LO, RING_BASE_HI and RING_SIZE (see Descriptor
ring and doorbell) can be written at any time. ``irq`` is high while any bit is set in
both IRQ_STATUS and IRQ_ENABLE, and follows them in the same cycle, so a
write that clears the last enabled bit has ``irq`` low when its BVALID
rises, unless a bit is set again in that cycle. LAST_JOB and LAST_CAUSE
change in the same cycle. A driver reads them as a pair when no further job
can end (after the interrupt of a failed job, or with STATUS.BUSY clear),
and otherwise relies on the first-error log for the cause.

ALARM_CE and ALARM_UE are set when the alarm output rises, so they fire
again after the alarm has been cleared and raised anew. The start-up
self-test does not set STDONE, because software finds its result in STATUS.
A job reports tag 0 in LAST_JOB when any beat of its descriptor came with an
error response, whatever beat it was, because its descriptor was never read.
This includes every job that ends with DESC_RD.

Self-test
---------

The self-test runs a tile of its own through the array, the accumulator
and the post-processor, once as INT8 and once as E4M3, then a depthwise row,
an element-wise pair and three more element-wise B rows through the element
lanes, and one beat through both DMA data FIFOs, with the prediction of each
checker inverted. It then flips one compared bit of every lockstep
comparator, and it expects every one of these checkers to raise its alarm.
Its steps are described in the microarchitecture document. It starts in the
cycle after the zero-fill ends, and again when software writes
``CTRL.SELFTEST`` while no job is open, in the halted and the fatal state as
well. In the fatal state it can run before, during or after the drain of the
bus (see Fatal state), with the same result and timing. An ignored write
sets nothing, so a driver clears IRQ_STATUS.STDONE before the write and
takes a STDONE that is still clear after the longest self-test time as an
ignored request.

A self-test started by ``CTRL.SELFTEST`` first waits 80 cycles before it
moves a row. The fatal state ends the running job at once, and rows that the
job issued before its abort can still be in the array, the accumulator, the
element lanes and the post-processor then. The wait lets them leave, so a
self-test written right after ``alarm_ue`` rises gives the result and the
timing of one written long after. During the wait its checkers are not yet
inverted, and an alarm raised there is reported as usual.

From the cycle in which ``s_axil`` takes the ``CTRL.SELFTEST`` write to the
first cycle with ``irq`` high (only IRQ_STATUS.STDONE enabled), the
self-test takes 1,132 or 1,133 cycles on the large build and 1,070 or 1,071
on the small, the shorter when the last scratchpad access of a job's DMA
wrote data read from DRAM (a self-test leaves this as it was). After a reset
it takes the longer time (``make test``, test ``selftest_repeat_length``).
STATUS.STDONE is first set about 3,100 cycles (large) or 1,510 cycles
(small) after the reset release, zero-fill included (``make test``, test
``selftest``). The start-up self-test follows the zero-fill with nothing in
the datapath and has no wait.

The self-test has a limit of 2,048 cycles, counted from its start, the wait
included. The DMA step waits for both DMA bits until the limit at most, and
the lockstep step still follows, so a self-test whose DMA check stays silent
fails a fixed number of cycles after the write, the same on both builds.
Counted the same way, the steps are:

=========================================  ======
step                                       cycles
=========================================  ======
write taken, CTRL.SELFTEST pulse, start    3
self-test up to the limit                  2,048
DMA step sees the limit                    1
settle after the DMA step                  9
lockstep flip                              1
rest of the lockstep step                  9
end of the sequence                        1
STATUS.STDONE set, then IRQ_STATUS.STDONE  1
total                                      2,073
=========================================  ======

With the limit L = 2,048 and the settle S = 9, the total is
3 + L + 1 + S + 1 + S + 1 + 1 = L + 2S + 7 = 2,073 cycles. A tile or lane
step that is still running at the limit ends the self-test sooner, without
the DMA and lockstep steps. The latest end comes when the limit falls in the
settle after the last lane step. The DMA step then still starts and sees
the limit at once, and the rest follows as in the table ten cycles later, so
``irq`` rises 2,083 cycles after the write.

While it runs, STATUS.STDONE is low, a doorbell waits, and a job starts
only after it has ended, as during the zero-fill. The alarms it provokes
set no ALARM bit, count in no counter, abort nothing and are not logged,
and no row counts in ROWS, MAC_ACTIVE or the stall counters while it runs,
its wait included. Its DMA beat makes no AXI transfer and counts in neither
DMA byte counter. Its lockstep step is the flip cycle and the nine after it
(see the table above), and every lockstep or burst tracker mismatch in it
is dropped in the same way and cannot make the engine fatal.

An ECC error found during the self-test is reported as usual (ALARM.ECC_UE
or ECC_CE with the summary bit and the output, the counter, and for ECC_UE
an entry in the error log against the ring head) and ends no job. Whether
an uncorrectable word read by the self-test also makes it fail depends on
the word and is not specified. A transport error outside the DMA step is
reported as usual too, except one of the element lanes. The lane transport
checks are inverted during the lane steps, so they are held back for the
whole self-test after its wait, as the DMA checks are during the DMA step,
and a real error there is not reported.

At the end, STATUS.STDONE is set and STPASS tells the result.
SELFTEST_FIRED (RO) holds one bit per checker, set when that checker fired
during the last self-test, and is cleared when a self-test starts. The
self-test passes when every bit marked reached below is set:

====  ==========  ===========  ==================================================
bit   name        reached      checker
====  ==========  ===========  ==================================================
0     ARRAY_INT   yes          integer stage residue, every stage of every channel, both passes
1     ACC         yes          accumulator read-modify-write residue, every channel
2     PPU         yes          requantization multiplier residue, every channel
3     ARRAY_FP    yes          float significand products, every stage of every channel, both passes
4     DMA_RD      yes          DMA read FIFO transport check at the scratchpad DMA port, all four words of the beat
5     DMA_WR      yes          DMA write FIFO transport check before W, all four words of the beat
6     LOCK_CMD    yes          ``tad_cmd``, A address generator, row issue, B loader, pixel address counter and write-back lockstep comparators, all must fire
7     LOCK_DMA    yes          DMA control lockstep comparator
8     ELEM        yes          every check of the element lanes, listed below
====  ==========  ===========  ==================================================

ELEM is set only when each of these checks fired in every lane on the
same row during the self-test (the weight word check, of which there is
one for all lanes, on at least one word):

- the transport check of the row word a lane reads, on a row on which the
  parity check of the lane bus sideband fired as well;
- the check of the selected byte against the residues of the checked word;
- the check of the stored weight byte against its stored residue (depthwise
  row);
- the transport check of each weight word as it is written into the weight
  register, on a word on which the parity check of the weight bus sideband
  fired as well;
- the seed check where the seed enters the lane arithmetic;
- the product check of ``m = c x d``;
- the difference check of a maximum and of a minimum, through its residue
  compare (the comparison of the difference's sign with the select shares
  that check's flop and is not driven on its own);
- the result check, on a row of each of the six lane operations: add
  (depthwise), pass (element-wise A row), maximum, subtract, minimum and
  multiply.

Bits not reached read as zero. A failure sets ALARM.SELFTEST and ALARM.UE,
which raise ``alarm_ue`` (and IRQ_STATUS.ALARM_UE), and leaves
SELFTEST_FIRED showing which checker stayed silent. No job is aborted and
the error log is not written. A failed self-test does not hold jobs either,
but a self-test that ran out of time can leave rows of its own in the
datapath. Software therefore resets the engine after a failure before it
runs a job, and the reset runs the self-test again.

Every check that the table does not name is left unexercised by the
self-test. Among them are the SECDED decoders of the scratchpad and the
accumulator with their address fold (ECC error injection reaches them), the
stage A word parity, the float bypass flag check, the row sideband and row
address parity checks, the command queue parity of the operand stager, the
burst tracker, the job flag duplicates and the held check result parity of
the command processor, and the abort watchdog.

The self-test works in the top 4 KiB of the scratchpad. It reads the
regions below and writes only its output row, and the values it reads do
not matter to its checks:

========================  =====================  =====================  ==========
data                      large build            small build            access
========================  =====================  =====================  ==========
A, two 32-byte chunks     0x7F000 to 0x7F03F     0x1F000 to 0x1F03F     read
element-wise B operand    0x7F020 to 0x7F03F     0x1F020 to 0x1F03F     read
output row                0x7F040 to 0x7F05F     0x1F040 to 0x1F05F     written
B, 64 bytes per channel   0x7F400 to 0x7FBFF     0x1F400 to 0x1F7FF     read
depthwise weight rows     0x7F400 to 0x7F7FF     0x1F400 to 0x1F5FF     read
parameters                0x7FC00 to 0x7FCFF     0x1FC00 to 0x1FC7F     read
========================  =====================  =====================  ==========

The element-wise B operand is the second chunk of A, and the depthwise
weight rows, one of 32 bytes per channel, lie inside B. After the start-up
self-test the output row holds what the self-test wrote, and the rest of the
scratchpad holds the zeros of the zero-fill. Software that starts a
self-test must not keep data in the output row, and must not leave an ECC
injection armed at a word of the output row or at accumulator row 0,
because the self-test's own writes take it. An uncorrectable word in the
regions it reads is reported as an ECC error, as above. The accumulator and
the parameter and weight buffers hold no state between jobs, so the
self-test changes nothing else that software can see.

Error log
---------

The log keeps the first error since it was last cleared, and OVERFLOW
tells that a later one was lost. The errors are the failures of jobs and
the uncorrectable safety events. A corrected ECC error is not logged, and
shows only in ALARM.ECC_CE, the ECC_CE counter and IRQ_STATUS.ALARM_CE. A
safety event is logged when it happens, with or without a job open. A job
failure is logged when the job ends, and only its first failure counts, so
a later AXI error of the same job, or one during its abort, is neither
logged nor counted in OVERFLOW.

When two errors arrive in the same cycle, a safety event is logged ahead of
a job error. A job that a safety abort ends also reports its end as a job
error, so that end finds the log full and sets OVERFLOW, unless software has
cleared the log in between. OVERFLOW is therefore expected after such a job
and cannot tell a second event of the same kind from it. A second safety
event of another kind shows as a second ALARM source bit. A driver that
sees ALARM.UE rise while STATUS.BUSY is set waits for the job to end (ERROR,
or BUSY clear) before it reads and clears the log, so that it reads both.
ERR_ADDR is the 40-bit value of ERR_ADDR_HI and ERR_ADDR_LO:

======================  ======================================  =====================================================
cause                   ERR_ADDR                                ERR_DETAIL
======================  ======================================  =====================================================
OPCODE to UNSUPPORTED   address of the descriptor               not defined
RD_SLVERR to WR_DECERR  AXI address of the first failing burst  the response that gave the cause, 3 when it is DECERR
DESC_RD                 AXI address of the failing burst        AXI response
ECC_UE, scratchpad      byte address of the 64-bit word         syndrome
ECC_UE, accumulator     row in bits 7:0, channel in bits 15:8   syndrome
ABORT                   zero                                    not defined
RESIDUE to LOCKSTEP     not defined                             not defined
WATCHDOG                not defined                             not defined
======================  ======================================  =====================================================

Software must not rely on a field marked not defined.

Safety events of one cycle make one log entry, with the cause, address and
detail of the first event in this order: ECC_UE of the scratchpad, ECC_UE of
the accumulator, RESIDUE, TRANSPORT, LOCKSTEP and WATCHDOG. The lockstep
comparators, the burst tracker, the job flags of the command processor and
the parity of the held check results all raise LOCKSTEP with no address, so
no order among them can be seen. Unless the watchdog expiry is the only
event, the cycle also makes one abort request with the same cause, and the
job that it ends takes that cause unless it had already failed. The events
that lose are not logged and set no OVERFLOW, but each of them sets its own
ALARM bit and counts one cycle in its own counter (the watchdog has no
counter). For example, a RESIDUE and a LOCKSTEP event in one cycle log
RESIDUE, set ALARM.RESIDUE and ALARM.LOCKSTEP, and add one to both counters.
A scratchpad and an accumulator ECC_UE in one cycle count one cycle in the
ECC_UE counter, and the log keeps the scratchpad's address and syndrome.
Of several uncorrectable scratchpad words found in one cycle, the log takes
a word that the DMA reads out of the scratchpad first, then one read as an
input row (A, or B of an element-wise job), then one read as weights or
parameters, and of the words of one read the one at the lowest address.

Two causes can go unlogged because of this order. A LOCKSTEP event that
meets an ECC_UE, RESIDUE or TRANSPORT event ends its job with the other
cause, and only ALARM.LOCKSTEP and the LOCKSTEP counter show it. The driver
should therefore take the LOCKSTEP recovery whenever ALARM.LOCKSTEP is set,
whatever cause was logged. WATCHDOG is logged only in a cycle with no other
safety event, so an event in the cycle the watchdog expires takes the entry
when the log is empty, and only ALARM.WATCHDOG and STATUS.FATAL show the
expiry.

Alarms
------

``alarm_ce`` rises on a corrected ECC error, and the job goes on.
``alarm_ue`` rises on an event of cause ECC_UE, RESIDUE, TRANSPORT or
LOCKSTEP (see Descriptor checks), a self-test failure or an abort watchdog
expiry, and the running job is aborted (a self-test runs with no job). It
also rises on a scrub report, which aborts nothing. Each
output is held until software clears it in ALARM:

====  ==========  ============================================
bit   name        meaning
====  ==========  ============================================
0     CE          ``alarm_ce`` (W1C clears the output)
1     UE          ``alarm_ue`` (W1C clears the output)
8     ECC_CE      a corrected ECC error occurred
9     ECC_UE      an uncorrectable ECC error occurred
10    RESIDUE     an event of cause RESIDUE
11    TRANSPORT   an event of cause TRANSPORT
12    LOCKSTEP    an event of cause LOCKSTEP, with or without a job open
13    SELFTEST    self-test failure
14    WATCHDOG    abort watchdog expired (the engine is then fatal)
15    SCRUB_UE    the scrub reported an uncorrectable word (no job is aborted)
====  ==========  ============================================

Clearing CE or UE clears the output and leaves the source bits 8 to 15 set
until they are written as well. A write that clears CE or UE takes its
output low in the cycle after its BVALID rises. An event that lasts sets its
bits again in every cycle of it, so the output rises again at once. No ALARM
bit keeps a job from being fetched or resumed. ``alarm_ue`` also rises on
entry to the fatal state, and falls like any alarm when software clears
ALARM.UE. There is no port for the fatal state, so a safety manager that
needs it reads STATUS.FATAL. During a passing self-test both outputs stay low.

An uncorrectable accumulator word read as a seed sets ECC_UE and no other
alarm bit, in a depthwise or element-wise job as in an array job. The
element lanes skip their check of an element-wise product on such a seed,
because the word can be wider than the product takes.

An abort stops issuing loads, tile commands and stores, lets the rows
already in the array drain, discards the output buffer instead of writing
it, and waits for every outstanding burst to complete.

Fatal state
-----------

The engine enters the fatal state when an abort has been pending for more
than 4,096 cycles, or when a lockstep comparator finds a mismatch in outputs
that its unit produced while the engine was aborting (the controller that
drains the abort is then not trusted to finish it). An abort
is pending from the cycle after a job records its first failure until the job
ends, and an error response of a data transfer is recorded in the cycle after
its handshake. This includes the wait of an abort during a descriptor fetch for the
last beat as well as the drain (STATUS.ABORTING), so no abort keeps
STATUS.BUSY set for longer than the watchdog. When the watchdog expires,
ALARM.WATCHDOG and ALARM.UE are set and the error log records WATCHDOG if it
is empty. It expires in the 4,097th cycle of the pending abort, so
``alarm_ue`` rises 4,099 cycles after the handshake of a failing response,
or 4,098 cycles after BVALID rises on a ``CTRL.ABORT`` write. A lockstep
mismatch during the drain sets ALARM.LOCKSTEP and ALARM.UE instead, and is
logged as LOCKSTEP. In both cases STATUS.FATAL and IRQ_STATUS.FATAL are set,
the running job ends at once with the cause of its abort (HALTED,
``LAST_CAUSE``, ``IRQ_STATUS.ERROR``), even when it still waits for a
descriptor beat, and no job runs until reset. Its ERROR interrupt comes 3
cycles after ``alarm_ue`` rises when the job was draining its abort, and 7
cycles after when it was waiting for a descriptor beat. A job
ended so before its descriptor arrived reports tag 0 in ``LAST_JOB``, and
the late beats are taken by the drain of the bus described below. A
mismatch before the abort only aborts the job. An upset of the
command processor's job state never lets its job end successfully or a
further descriptor fetch start. During the descriptor fetch and check, while
the job runs and while it waits out its end window, such an upset only
aborts the job with LOCKSTEP. During an abort drain it can make the engine
fatal. With no job open, it sets the LOCKSTEP alarm, logged against the ring
head, and no job ends.

A drain leaves the engine out of the fatal state only if its end comes in
time: the ERROR interrupt (see Descriptor ring and doorbell for its cycle)
must come no later than ``alarm_ue`` would rise. The job reports its own
cause either way. For example, a job whose failing response and last
response belong to one transfer stays out of the fatal state when the last
response is taken at most 4,094 cycles after the failing one, and so does a
drain after a ``CTRL.ABORT`` write whose last response is taken at most
4,094 cycles after the write's BVALID rises. A last response one cycle
later lets the watchdog expire in the cycle in which the job ends. The
engine then becomes fatal and logs WATCHDOG, and the job's ERROR interrupt
comes 1 cycle after ``alarm_ue`` rises.

The command processor keeps two flags of its own beside the job state (a job
is open, and a descriptor fetch is owed) in two flops each. An upset of
either flag is corrected in the cycle it happens and changes nothing that
the engine does. It raises the LOCKSTEP alarm in that cycle (ALARM.LOCKSTEP
and ALARM.UE, one cycle in the LOCKSTEP counter and an entry in the error
log) and the abort request follows in the next cycle. A job still open then
ends with LOCKSTEP, or with its own cause if it had already failed (an abort
being drained keeps ABORT), and the ring halts at it. The engine does not
become fatal, so RESUME runs the job again in full. An upset in the last cycle of a job, or with no job open,
leaves the job reported as it would have been, and the alarm is logged
against the ring head with no job ended.

The results of the descriptor check that the running job reads (addresses,
strides, shapes and the values derived from them) are held with parity. An
upset of one of them raises the LOCKSTEP alarm as a flag upset does, and the
job ends with LOCKSTEP. The engine does not become fatal, so RESUME runs the
job again.

In the fatal state the engine completes every burst already accepted on
``m_axi`` by itself: no new address is issued (one already presented stays
valid until accepted), the missing write beats of each accepted burst are
sent with all strobes low and ``wlast`` on the burst's last beat, and every
read beat and write response is accepted. A read beat accepted in the fatal
state is discarded and never written to the scratchpad, and a write beat of
the job that was not yet on the bus is dropped. When nothing is in
flight, ``STATUS.DRAINED`` is set and the engine can be reset alone, without the
interconnect. STATUS.IDLE rises once DRAINED is set and the rows of the
ended job have left the datapath (see Self-test), so an SoC that waits for
it may gate the clock (see Clock). DRAINED rises two cycles after the last response of those
bursts, at most 16 reads and 8 writes of up to 32 beats, so a driver waits
as long as its interconnect takes to complete that many. If the engine's
own count of the bus goes wrong (a response arrives with none owed),
DRAINED stays clear and the interconnect must be reset with the engine.

Background scrubbing
--------------------

Weights that stay resident across many jobs can collect single-bit upsets
until a second upset in the same word makes it uncorrectable. The scrub
reads the scratchpad row by row in the background and writes back every
word that it can correct. It takes a bank pair only in a cycle in which no
port asks for that pair, so it never delays a job, a DMA transfer or a
self-test, and every wait bound and performance figure of the engine holds
with the scrub running at its fastest rate.

The scrub is enabled by SCRUB_CTRL.ENABLE, which reset clears, so the
bring-up sequence sets it (see Using the engine). It reads one 32-byte row
(four 64-bit words) at a time in row order, from SCRUB_ROW.NEXT up to the
last row of the scratchpad (16,383 on the large build, 4,095 on the small),
and then from row 0 again. A read of the last row completes a sweep and
counts in SCRUB_SWEEPS. The scrub reads a row only after the write-back of
the row before it has been made or cancelled, and never sooner than
max(INTERVAL, 4) cycles after its previous read, where INTERVAL is
SCRUB_CTRL.INTERVAL and an INTERVAL of 0 acts as 1.

On an engine with no job, no DMA transfer, no self-test and no word that
needs a write-back, every scrub read is made at the earliest cycle, so
SCRUB_ROW.NEXT advances by one exactly every max(INTERVAL, 4) cycles and a
sweep of R rows takes exactly

    T = R x max(INTERVAL, 4) cycles,

with R = 16,384 on the large build and 4,096 on the small. At INTERVAL 1 a
sweep takes 65,536 cycles on the large build and 16,384 on the small, and at
INTERVAL 100 it takes 1,638,400 and 409,600. While the engine is busy a read
waits until its pair is free, so a sweep takes longer by an amount that
depends on the traffic.

Each word of a row that the scrub reads is handled by its decode:

====================================  ========================================================
word read by the scrub                what the scrub does
====================================  ========================================================
no error                              nothing
single-bit error                      writes the corrected code word back and counts the word
                                      in SCRUB_CE; no alarm, no ECC_CE count and no log entry
uncorrectable, not yet reported       reports it: counts it in SCRUB_UE, puts its address in
                                      SCRUB_UE.ADDR if VALID is clear (and sets VALID), sets
                                      IRQ_STATUS.SCRUB_UE and ALARM.SCRUB_UE, raises
                                      ``alarm_ue`` and enters the word in the table of
                                      reported words; the word itself is not written
uncorrectable, already in the table   nothing
uncorrectable, with a corrected       nothing, because the good data is already on its way
write-back of a port read queued
the word that the last scratchpad     nothing, until a port reads or writes that word
injection was taken on
====================================  ========================================================

A port write granted to a word after the scrub has read it, and before the
scrub's write-back of it is granted or its report is made, cancels that
write-back or report, so newer data always stays. The report of a row read
in cycle T is made in cycle T + 4, so writes granted up to T + 3 cancel it.
The words of one row are reported together, and when SCRUB_UE.ADDR takes
such a report it holds the lowest of them. The table holds 8 words, and a
port write to a word removes it from the table, so a word that is written
and later goes bad again is reported again. A reset empties the table, so
the words still bad after a reset are reported once more. An uncorrectable
word found while the table is full is reported but not entered, and is
then reported again on every sweep until a table entry is freed
(SCRUB_UE.FULL shows this case).

A scrub report does not abort the running job and makes no error log
entry, because the word may not belong to the job. A job that reads the
word finds the error at its own read, ends with ECC_UE and halts the ring,
as for any uncorrectable word. A port read of a reported word keeps
reporting ECC_UE until the word is written.

The scrub pauses during the zero-fill and while a self-test runs, and then
resumes at SCRUB_ROW.NEXT, so the zero-fill and the self-test keep their
exact timing and scratchpad use. With ENABLE set during the zero-fill, one
read can still be granted in the cycle between the end of the zero-fill and
the start of the start-up self-test, so NEXT can read 1 while that self-test
runs. Clearing ENABLE lets the read in flight and its write-back finish and
stops the scrub there, and setting it again resumes at SCRUB_ROW.NEXT. A new
INTERVAL applies from the next read. The scrub runs through jobs, aborts,
the halted state and the fatal state. Reset puts SCRUB_ROW.NEXT,
SCRUB_SWEEPS and SCRUB_UE at zero and disables the scrub.

The scrub control is not duplicated, except for the mask of words to write
back, which is kept twice and written only where both copies agree. A
single fault in the control can stop the scrub, make it skip or repeat
rows, report a word that is good or miss a bad one, or write a corrected
code word to another word than the one it read. It cannot make a port read
return wrong data without an alarm, because the check bits of both RAM
codes fold in the word address and a code word written to another address
decodes there as uncorrectable.

ECC error injection
-------------------

The check bits of every scratchpad and accumulator word include its
address, so a word returned from another address than the one read (a RAM
address fault) is reported as an uncorrectable ECC error. ERR_DETAIL then
holds the difference of the two address folds, not a bit position. An
accumulator word that missed its last write (a lost or misdirected write)
is reported the same way, with 0x38 in ERR_DETAIL when the row is right.

A port read corrects every scratchpad word that holds a single-bit error
and writes every corrected word back, all those of an A or B row or a DMA
beat and those of other ports' reads in the same cycle, so the next read of
each finds no error. A cycle with corrected words counts once in ECC_CE
however many words it corrects. The write-backs wait in a queue of twelve
rows. While it could not take the corrections of every read in flight, the
scratchpad holds new DMA, A and B reads until the queue is empty, so no
correction is dropped. A job that reads no word with an error is never
held. With holds, a read waits at most 148 cycles for its grant on the A
port and 592 on the others (microarchitecture document, Scratchpad).

While INJ_CTRL.ARM is set, the next write to the target word flips code bit
BIT0, and BIT1 as well when DOUBLE is set, and ARM then clears itself:

===========  ==========================================  ==========================================
item         scratchpad (TARGET 0)                       accumulator (TARGET 1)
===========  ==========================================  ==========================================
INJ_ADDR     byte address of the 64-bit word, bits 2:0   row in bits 7:0, channel in bits 15:8,
             and the bits at and above the scratchpad    the other bits ignored
             size ignored
code word    72 bits: data 63:0, check bits 71:64        39 bits: data 31:0, check bits 37:32,
                                                         overall parity 38
writes       DMA and write-back writes, never the        every write but the start-up fill
             zero-fill, a corrected write-back or a
             scrub write-back
===========  ==========================================  ==========================================

BIT0 and BIT1 are below the width of the code word, BIT1 differs from BIT0
when DOUBLE is set, and an accumulator channel is below ``TAD_CHANNELS``.
A write to the target word takes the injection and clears ARM even when
these rules are broken, and then flips fewer bits than asked, or none. A write of
INJ_CTRL always takes effect. ARM holds the written value, and an ARM of 1
arms a new injection, even when the previous injection is taken in the
cycle of the write or the cycle before it.

Counters
--------

Nineteen 64-bit counters sit at ``0x100 + 8 x index``, low word first.
Reading a low word copies the high word of the same counter into a shadow,
and a read of the high word returns that shadow, so a read of the low word
followed by the high word gives one consistent 64-bit value. There is one
shadow for all counters, so the pair must not be split by a low read of
another counter, and a high word read without its low word returns whatever
the last low read left there (zero after reset). ``CTRL.CNTCLR`` clears
every counter (not the shadow) and wins over an event in the same cycle. A
counter shows an event a few cycles after it happens, and wraps at 2^64.

=====  ==============  ===============================================
index  name            counts
=====  ==============  ===============================================
0      BUSY            cycles with STATUS.BUSY set
1      ROWS            rows issued, into the array or to the lanes
2      MAC_ACTIVE      cycles with a valid row in any stage
3      STALL_A         issue cycles lost waiting for an A row
4      STALL_B         lost waiting for B words
5      STALL_PARAM     lost waiting for parameters
6      STALL_SPACING   lost to the pass-spacing interlock
7      STALL_CREDIT    lost waiting for output-buffer credit
8      DMA_RD_BYTES    16 for each R beat of a data read, beats with an error response and beats drained by an abort included, descriptor fetches not (not defined in the fatal state)
9      DMA_WR_BYTES    16 for each W beat of the DMA, not the beats of the fatal drain
10     JOBS            jobs ended, failed ones included
11     ECC_CE          cycles with a corrected ECC error
12     ECC_UE          cycles with an uncorrectable ECC error
13     RESIDUE         cycles with a residue mismatch
14     TRANSPORT       cycles with a transport mismatch
15     LOCKSTEP        cycles with a lockstep mismatch
16     SCRUB_READS     rows read by the scrub
17     SCRUB_CE        words in which the scrub found a single-bit error, written back or cancelled
18     SCRUB_UE        uncorrectable words reported by the scrub
=====  ==============  ===============================================

Using the engine
----------------

A driver brings the engine up as follows:

1. Release ``rst_n`` together with the interconnect and memory behind
   ``m_axi`` and the host behind ``s_axil``.
2. Read ID and BUILD to learn the build.
3. Poll STATUS until FILLED and STDONE are both set (2,048 cycles of
   zero-fill on the large build and 512 on the small, then about 1,000 cycles
   of self-test), and read STPASS. The zero-fill and the self-test's limit of
   2,048 cycles bound the wait, so a driver that has seen no STDONE 5,000
   cycles after the release on the large build, or 3,000 on the small, takes
   the engine as faulty. A failed start-up self-test leaves ALARM.SELFTEST
   set and ``alarm_ue`` high. The driver then resets the engine, which runs
   the self-test again, and treats the engine as faulty if it fails again.
4. Write RING_BASE_LO, RING_BASE_HI and RING_SIZE (at least two), RING_TAIL
   as zero if the ring was used before, the interrupt causes wanted in
   IRQ_ENABLE, and 0x1 to CTRL, which sets ENABLE and puts the head at zero.
5. Load the tensors that jobs keep resident with COPY jobs, ahead of the
   jobs that read them.
6. Write SCRUB_CTRL with ENABLE set and the INTERVAL wanted. INTERVAL 1
   sweeps the scratchpad fastest (see Background scrubbing).

A job is submitted as follows:

1. Check that the ring has room: the tail plus one, modulo RING_SIZE, must
   differ from RING_HEAD.
2. Write the descriptor at ``RING_BASE + 128 x tail``, with its interrupt
   bit set if the driver wants DONE for it, and clean it and the job's DRAM
   inputs out of the processor's caches.
3. Write the new tail to RING_TAIL. One tail write can submit several
   descriptors.

DONE is one bit for all jobs. When it rises the driver clears it and reads
RING_HEAD: every descriptor from the head it last saw up to, not including,
RING_HEAD has ended successfully. The ring has drained when RING_HEAD equals
RING_TAIL and STATUS.BUSY is clear.

A job that fails raises ERROR instead and halts the ring at its descriptor.
The driver reads LAST_CAUSE, ERR_INFO, ERR_ADDR, ERR_DETAIL and ALARM,
clears ERR_INFO.VALID, ALARM and IRQ_STATUS, and then acts on the cause.
It clears them before RESUME, so that afterwards they report the resumed
job alone, although no ALARM bit has to be clear for RESUME to run. An alarm can also rise with no job ended,
and then the ALARM bit tells what to do:

============================  ===============================  ====================================================
event                         engine left                      what software does
============================  ===============================  ====================================================
OPCODE to UNSUPPORTED         halted, no transfer made         rewrite the descriptor and write RESUME, or write
                                                               SKIP and then RESUME to drop it
RD_SLVERR to WR_DECERR        halted, output partly written    correct the address or the memory map, then RESUME,
                                                               which runs the whole job again
DESC_RD                       halted, tag 0 in LAST_JOB        correct the memory behind the ring, or RING_BASE
                                                               while halted, then RESUME
ECC_UE                        halted, ``alarm_ue`` high,       restore every resident tensor that the job reads
                              output partly written            (ERR_ADDR names the first bad word) as below, then
                                                               RESUME. An accumulator error needs no restore.
RESIDUE, TRANSPORT            halted, ``alarm_ue`` high,       RESUME. A transient fault is gone, and a fault that
                              output partly written            repeats on the same job points to a permanent
                                                               defect.
LOCKSTEP                      halted, ``alarm_ue`` high,       RESUME. If the alarm rises again during the resumed
                              output partly written            job or the engine becomes fatal, reset it, because
                                                               a lockstep pair that an upset left out of step gets
                                                               back in step only through reset. A resumed job that
                                                               ends without ALARM.LOCKSTEP shows the engine has
                                                               recovered.
ABORT                         halted, output partly written    RESUME to run the job again, or SKIP to drop it
WATCHDOG                      fatal and halted, ``alarm_ue``   wait for STATUS.DRAINED and reset the engine
                              high, bursts being drained       alone, or reset it with the interconnect if
                                                               DRAINED stays clear
ALARM.CE alone                running, ``alarm_ce`` high       nothing more, because the word was corrected and the
                                                               job went on
ALARM.LOCKSTEP, no job ended  as before, ``alarm_ue`` high     nothing to resume, because no job failed. If the
                                                               alarm rises again, reset the engine.
ALARM.SCRUB_UE                running, ``alarm_ue`` high       read SCRUB_UE.ADDR and the SCRUB_UE counter, clear
                                                               SCRUB_UE.VALID, ALARM and IRQ_STATUS.SCRUB_UE, and
                                                               restore every resident tensor that holds a reported
                                                               word as below. A word outside every tensor needs
                                                               nothing, and its next write repairs it. When the
                                                               counter rose by more than one, the other words are
                                                               not logged, so restore every resident tensor.
ALARM.SELFTEST                no job affected, ``alarm_ue``    reset the engine, and treat it as faulty if the
                              high                             self-test fails again. SELFTEST_FIRED shows which
                                                               checker stayed silent.
============================  ===============================  ====================================================

A reset is always allowed in place of RESUME. A job that wrote part of its
output before failing leaves that part in memory, and RESUME writes it again
in full. The one exception is an in-place ELTWISE job, whose input must be
restored first (see Job types). STATUS.FATAL, from any cause, is left only
by reset, and the procedure is that of WATCHDOG above.

A resident tensor is restored with COPY jobs, which need the ring. While
the ring is halted nothing is fetched, so the driver rewrites the
descriptors from the head on: first the COPY jobs, then the failed job and
the jobs that were pending after it. It moves the tail to match and writes
0x5 to CTRL (ENABLE and RESUME).

A reset clears the ring registers and zero-fills the scratchpad. After one,
the driver brings the engine up again, loads the resident tensors again,
and writes the descriptors that were still pending, the failed one first,
from ring index zero.

The limits of the fields and of the engine are collected here. A job that
breaks a limit with a check fails its descriptor check with the cause given.

=========================================  ==================================  =====
limit                                      value                               check
=========================================  ==================================  =====
channels per group                         32 large, 16 small                  none
scratchpad size                            512 KiB large, 128 KiB small        RANGE
tile field                                 1 to 256 rows (GEMM: pixels)        SHAPE
tile (GEMM: pixels)                        at most 256 output pixels           SHAPE
output width (CONV, DWCONV, ELTWISE)       at most 256, because a tile is      SHAPE
                                           whole output rows
kernel height and width                    1 to 15 each                        SHAPE
strides and dilations                      1 to 15 each                        SHAPE
paddings                                   0 to 15 each                        none
DWCONV taps (kernel height x width)        at most 32                          SHAPE
K passes of a group                        at most 65,535                      SHAPE
channel chunks per pixel                   at most 4,095                       SHAPE
A band in DRAM                             at most 65,535 pixels               SHAPE
K passes per B run                         0 to 65,535, where 0 or at least    none
                                           the group's passes is the group
heights, widths and channel counts         1 to 65,535                         SHAPE
requantization and element-wise shift      0 to 47, larger values act as 47    none
scratchpad addresses, strides, sizes       multiples of 32 bytes               ALIGN
DRAM addresses and strides                 multiples of 16 bytes               ALIGN
COPY bytes per line                        a multiple of 16 bytes              ALIGN
COPY bytes per line, resident side         at most the scratchpad size         RANGE
COPY lines and planes                      1 to 65,535                         SHAPE
resident addresses                         below the scratchpad size           RANGE
other pixel strides                        at least the padded pixel           none
line stride                                at least width x pixel stride       none
DRAM regions                               end below 2^40                      none
DRAM output pixel stride                   the padded output pixel             SHAPE
ring base                                  128-byte aligned                    none
ring size                                  2 to 65,535 descriptors,            none
                                           RING_SIZE - 1 of them pending
outstanding bursts on ``m_axi``            16 reads, 8 writes                  none
full-rate pass of an array job or DWCONV   at least 105 rows large, 89 small,  none
                                           plus one for each weight read that
                                           meets an operand read or output
                                           write on its bank pair during the
                                           reload, or the pass stalls
=========================================  ==================================  =====

Concurrent requests
-------------------

+------------------------------------------+------------------------------------------+
| requests that meet                       | outcome                                  |
+==========================================+==========================================+
| CSR clear and hardware set of one bit in | the bit stays set                        |
| one cycle (IRQ_STATUS, ALARM)            |                                          |
+------------------------------------------+------------------------------------------+
| clear of ERR_INFO.VALID and a new error  | the log empties first, and the new error |
| in one cycle                             | becomes the first entry                  |
+------------------------------------------+------------------------------------------+
| INJ_CTRL write and an injection taken in | the write wins: ARM holds the written    |
| the cycle of the write or the cycle      | value, and an ARM of 1 arms a new        |
| before                                   | injection                                |
+------------------------------------------+------------------------------------------+
| several safety events in one cycle       | one abort request and one log entry, of  |
|                                          | the first event in the order given in    |
|                                          | Error log                                |
+------------------------------------------+------------------------------------------+
| CSR write and read of one register in    | the order is free, and the read returns  |
| flight together                          | the value from before or after the write |
+------------------------------------------+------------------------------------------+
| several bits in one CTRL write           | they act in the same cycle, each in the  |
|                                          | state the engine is in then (see Control |
|                                          | and status registers)                    |
+------------------------------------------+------------------------------------------+
| RESUME and SKIP in one write             | SKIP acts first, then RESUME             |
+------------------------------------------+------------------------------------------+
| RESUME or SKIP while the failed job      | ignored, so software waits for           |
| still drains its abort or waits out its  | STATUS.HALTED or IRQ_STATUS.ERROR        |
| end                                      |                                          |
+------------------------------------------+------------------------------------------+
| doorbell during a self-test              | the job waits until the self-test ends   |
+------------------------------------------+------------------------------------------+
| CTRL.SELFTEST in the cycle in which a    | the self-test runs first, and the job    |
| fetch would start                        | waits for it                             |
+------------------------------------------+------------------------------------------+
| CTRL.SELFTEST while a job is open, or    | ignored, and STATUS.STDONE, STPASS and   |
| during the zero-fill or a self-test      | SELFTEST_FIRED keep their values         |
+------------------------------------------+------------------------------------------+
| ENABLE cleared in the cycle in which a   | the order is free: the descriptor is     |
| fetch would start                        | either fetched and its job runs to its   |
|                                          | end, or not fetched                      |
+------------------------------------------+------------------------------------------+
| doorbell during a descriptor fetch       | the fetch completes, and the new tail is |
|                                          | compared with the head when the job      |
|                                          | ends, so no doorbell is lost             |
+------------------------------------------+------------------------------------------+
| abort in the same cycle as job           | a job whose end has not been reported    |
| completion                               | ends with cause ABORT, and an abort with |
|                                          | no job running does nothing              |
+------------------------------------------+------------------------------------------+
| abort during the descriptor check, up to | the job ends with ABORT and ``ERR_ADDR`` |
| the cycle in which the check reports     | zero, whatever the check would have      |
|                                          | found                                    |
+------------------------------------------+------------------------------------------+
| reads of LAST_JOB and LAST_CAUSE while   | a job can end between the two reads, so  |
| jobs end                                 | they form a pair only when no job can    |
|                                          | end                                      |
+------------------------------------------+------------------------------------------+
| two scratchpad ports on one bank pair    | served one after the other in the        |
|                                          | scratchpad's own order with ageing, and  |
|                                          | the results do not depend on the order   |
+------------------------------------------+------------------------------------------+
| pending corrected write-back and a newer | the write-back is cancelled, and the     |
| write to the same word                   | newer data stays                         |
+------------------------------------------+------------------------------------------+
| scrub read of a word and a port write    | the scrub's write-back or report of that |
| granted to it before the scrub's         | word is cancelled, and the newer data    |
| write-back                               | stays                                    |
+------------------------------------------+------------------------------------------+
| scrub request and a port request on one  | the port is granted, and the scrub waits |
| bank pair                                | for a cycle with no other request        |
+------------------------------------------+------------------------------------------+
| clear of SCRUB_UE.VALID and a new scrub  | the log empties first, and the new       |
| report in one cycle                      | report becomes its entry                 |
+------------------------------------------+------------------------------------------+
| scrub report and a job's read of the     | both are reported: the job ends with     |
| same word                                | ECC_UE, and the scrub's report stands    |
+------------------------------------------+------------------------------------------+
| overlapping tensor regions within a job, | not detected, and the overlapped bytes   |
| or a staging region over a resident      | end up in an undefined mix of old and    |
| tensor                                   | new values, with no alarm and no hang    |
+------------------------------------------+------------------------------------------+

Floating-point stage
--------------------

The floating-point path of the stage follows the rules below. Every float job
runs at one row per cycle like INT8, so the large build does 1,024 FP8 or 512
BF16 or FP16 multiply-accumulates per cycle.

- Denormal inputs (A, B and the incoming FP32 value) are flushed to zero.
- Products are exact. A product's exponent is the sum of its operands'
  unbiased exponents, kept in a wide signed field, so a product below the
  FP32 normal range (exponent below -126) still takes part in the sum.
- The products and the incoming value are aligned to the largest exponent
  ``E`` among them, in a window of W = 97 bits from bit position ``E + 4``
  down to ``E - 92``. A term's bits shifted below the window are ORed into
  its bottom bit (the sticky rule), before the term is negated for the sum.
  A term with a bit below the window is called cut.
- When exactly one term is cut and the other terms add up to exactly zero,
  the stage takes that term alone in place of the window sum (the isolated
  term rule). A term has at most 24 significant bits, so it passes the
  rounding unchanged and only the range check applies to it.
- The sum is rounded once, to nearest even, to FP32.
- The range is checked after rounding. A result below the FP32 normal range
  is flushed to a zero with the sign of the sum; no stage emits a denormal. An exact zero sum is +0.
- Overflow gives a signed infinity. Infinity times zero, infinity minus
  infinity and any NaN input give the canonical NaN 0x7FC00000.
- E4M3 has no infinity: exponent 1111 with mantissa 111 is NaN, and the other
  codes with exponent 1111 are normal numbers (up to 448).
- On a float row the stage outputs zero, infinity and NaN bypass flags of
  its output word, and the next stage takes them with the word instead of
  decoding it again. An integer row carries only a zero flag, set when every
  product of the stage is zero, and its sum is never checked against it.

A float sum depends on the order of its terms, so the order is fixed. The
sum of one output starts from the bias and takes the passes in weight order
(kernel row, kernel column, channel chunk), each pass through stages 0 to 7
in turn. Stage ``s`` adds the two or four products of word ``s`` of the
chunk (bytes ``4s`` to ``4s+3``) to the value from stage ``s-1`` and rounds
once. Between K passes the FP32 value is held in the accumulator buffer
unchanged, so the result does not depend on how the passes are split into K
runs or tiles.

Error bound. When no term is cut, the stage result is the exactly rounded
sum. Otherwise every normal result is within one ulp of the exactly rounded
sum ``S``, for the following reasons. The term that sets ``E`` is never cut,
and a cut term lies below ``2^(E-68)``.

- A BF16 or FP16 stage has three terms. With two of them cut, the third
  outweighs them and the sum cannot cancel. With one cut, the other two
  either add up to exactly zero, and the isolated term rule returns ``S``
  itself, or their sum is at least ``2^(E-24)``: two terms cancel only when
  their leading bits are at most one position apart, and then neither has a
  bit below ``2^(E-24)``. So ``|S| >= 2^(E-25)``, and the bits dropped, less
  than ``2^(E-92)``, are far below an ulp of ``S``.
- An FP8 stage has four products, which all lie between ``2^-32`` and
  ``2^32`` on a grid of ``2^-32``. While ``E`` is 36 or less, the window
  reaches below ``2^-56``, so no product is cut and only the incoming value
  can be. The products then add up either to zero, and the isolated term rule
  returns the incoming value, or to at least ``2^-32``, while a cut incoming
  value lies below ``2^-33``. The bits dropped are then less than ``2^-56``,
  which is an ulp of ``2^-33``. When ``E`` is above 36, the incoming value
  sets it and outweighs the four products together, so the sum cannot cancel.

For example, with BF16 terms ``c = 1 + 2^-4 + 2^-10``, one product exactly
``-c``, the incoming value ``c`` and another product ``2^-100``, the product
``2^-100`` is the only cut term and the stage returns it exactly
(0x0D800000).
