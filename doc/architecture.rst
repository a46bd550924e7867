Tadcaster-NPU microarchitecture
===============================

The engine is a weight-stationary systolic array of ``TAD_CHANNELS`` channels,
each a chain of eight ``tad_mac`` stages. One 256-bit A row is issued per
cycle and broadcast, word by word, to the stages of every channel; each
channel holds its own stationary B words and produces one output column. The
row feeding the array comes from the scratchpad through ``tad_opf``, the
running sums live in ``tad_acc`` between K passes, and the last pass goes
through ``tad_ppu`` back into the scratchpad. ``tad_cmd`` turns descriptors
into DMA transfers and tile commands, and ``tad_safe`` turns ECC and residue
events into alarms and aborts.

.. code-block:: text

                 s_axil                                   m_axi
                   |                                        |
               +-------+   ring, doorbell   +-------+   +-------+
               |tad_csr|<------------------>|tad_cmd|-->|tad_dma|
               +-------+                    +-------+   +-------+
                   ^                     tile |   ^         |
                   |                  commands v   | release |
               +--------+   abort   +-------+      |    +-------+
               |tad_safe|<--------->|tad_opf|<----------|tad_spm|<--+
               +--------+           +-------+  A, B     +-------+   |
                   ^                 | A words, B words             |
                   |                 v                               |
                   |  +---------+  +-------+  +-------+   write-back  |
                   +--|tad_array|->|tad_acc|->|tad_ppu|--------------+
                      +---------+  +-------+  +-------+

All numbers below are localparams in ``rtl/include/tad_defs.vh``; the text
names them rather than repeating their values where they may change.

Conventions
-----------

Every unit uses non-ANSI port lists so that the widths can use the
localparams of ``tad_defs.vh``, which each module includes in its body. A
signal carries the prefix of the unit that drives it (``tad_opf_row_valid``
is driven by ``tad_opf``), and a pipeline register carries the suffix of its
stage (``_s1``, ``_s2``). Handshakes are valid and ready, and a transfer
happens in a cycle where both are high. A signal called a pulse is high for
exactly one cycle per event.

The transport residue of a 32-bit word is its unsigned value modulo 3, coded
in two bits. Word ``i`` of a bus has its residue in bits ``[2i+1:2i]`` of the
matching residue bus. The code 3 is never generated, and every checker flags
it.

Build parameters
----------------

=====================  ===============  ===============
parameter              large build      small build
=====================  ===============  ===============
``TAD_CHANNELS``       32               16
``TAD_SPM_BYTES``      524,288          131,072
scratchpad pair depth  2,048 rows       512 rows
accumulator rows       256              256
=====================  ===============  ===============

The build is chosen by the include path: ``rtl/tad_large.f`` puts
``rtl/include/large`` on it and ``rtl/tad_small.f`` puts
``rtl/include/small``. Both hold only ``tad_build.vh``.

Stage latency and the row timeline
----------------------------------

The stage latency ``TAD_L`` is 6 cycles for every format. We fixed it from
the floating-point path, which needs the significand multiply, the exponent
compare and alignment, a wide add, the normalize shift and the rounding
increment. At the slow corner a 32-bit add takes about 1.1 ns and a 16x16
multiply about 1.5 ns against the 2.5 ns cycle, so each of those steps gets
its own cycle. The integer path computes in fewer cycles and is padded to the
same latency.

A row issued by ``tad_opf`` in cycle t moves through the datapath on a fixed
timeline. Nothing inside the array, the accumulator or the post-processor
stalls, so every unit derives its own timing from this table.

=================================  ==========================================
cycle                              event
=================================  ==========================================
t                                  ``tad_opf_row_*`` sideband valid, accumulator read address
t + ``TAD_SEED_LAT``               A word 0 and the seed (bias or accumulator value) at stage 0 input
t + ``TAD_SEED_LAT`` + s x L       A word s and the sum of stage s-1 at stage s input
t + ``TAD_ARRAY_OUT``              stage 7 result at the array output (``tad_array_valid``)
t + ``TAD_ACC_WR_LAT``             accumulator write of a middle-pass row
t + ``TAD_ARRAY_OUT`` + 1          last-pass row at the ``tad_ppu`` input
t + ``TAD_PPU_OUT``                row leaves the requantizer; its parameters are no longer needed
=================================  ==========================================

With L = 6, ``TAD_ARRAY_OUT`` is 51 cycles. The pass-spacing distance
``TAD_PASS_SPACING`` (55 cycles) is the least number of cycles between the
issue of row m of pass k and the issue of row m of pass k+1. A pass of at
least ``TAD_PASS_SPACING`` rows never waits on it.

Scratchpad
----------

``tad_spm`` holds 16 single-port banks of 128-bit rows, each row two
(72,64) SECDED words. Banks are paired into eight 256-bit bank pairs. A
32-byte row address ``r`` maps to pair
``p = r[2:0] ^ r[5:3] ^ r[8:6] ^ r[11:9]`` (bits beyond the address width
read as zero) and to line ``r >> 3`` within the pair, which is a bijection.
A 16-byte DMA beat address ``b`` selects row ``b >> 1`` and the bank
``b[0]`` within that pair.

The four ports are:

========  ========  =========================================================
port      width     use
========  ========  =========================================================
DMA       128 bits  read or write of one beat (``tad_dma``)
A         256 bits  read of one row (``tad_opf`` A stream)
B         256 bits  read of one row (``tad_opf`` B and parameter loads)
WB        256 bits  write of one row with an enable per 64-bit word (``tad_ppu``)
========  ========  =========================================================

A request is held with its address until the grant, and the grant may depend
combinationally on the request in the same cycle. Read data returns exactly
``TAD_SPM_RD_LAT`` (4) cycles after the cycle of the grant, so each port is
served in order. Each bank pair grants one request per cycle, and the corrected
write-back of a single-bit error competes as a fifth requester. The priority
in each pair is:

1. any requester whose age counter has reached ``TAD_SPM_AGE_LIMIT`` (8),
   in the fixed order WB, B, DMA, corrected write-back;
2. the A port;
3. the other requesters in the fixed order WB, B, DMA, corrected write-back.

A requester's age counts the cycles its current request has waited and
clears on its grant. A port other than A therefore waits at most
``TAD_SPM_AGE_LIMIT`` + 4 cycles for a grant (the limit, then at most three
older aged requesters ahead of it in the same pair), and the A port at most
4 cycles, because only aged requests beat it and each of them then
restarts its age. A corrected write-back is cancelled when any port is
granted a write to the same 64-bit word after the read that found the error,
so stale data can never overwrite newer data. A read granted after a write to
the same word, in any port, returns the new data.

The (72,64) code keeps data in bits 63:0 and check bits in 71:64. The data
columns of the check matrix are the 56 weight-3 vectors of 8 bits in
lexicographic order followed by the eight rotations of 0x1F, and check bit
``j`` has the column ``1 << j``, so every column is distinct and of odd
weight. A corrected word waits in a four-entry queue, oldest first; a word
already queued is not queued twice, and when the queue is full the correction
is dropped (the word stays correctable and is corrected at its next read).
Write residues are checked on the DMA port and, for the enabled words, on the
WB port. When several errors are found in one cycle the report names an
uncorrectable one first, then the lowest port (DMA, A, B), then the lowest
word. Injection applies to DMA and WB writes only, never to the zero-fill or
a corrected write-back.

After reset the scratchpad writes zero with valid check bits into every word
(``TAD_SPM_DEPTH`` cycles, 2,048 on the large build) and grants nothing until
``tad_spm_filled`` rises. The DMA write data carries transport residues that
are checked before encoding; the read data of all ports carries residues
generated right after decode. An uncorrectable error returns the data with
``rerr`` set and raises ``tad_spm_ue``; a corrected one raises ``tad_spm_ce``.
Both report the 64-bit word address and the syndrome of one event per cycle.

ECC error injection flips bit ``inj_bit0`` (and ``inj_bit1`` when
``inj_double`` is set) of the 72-bit code word of the next write to the
64-bit word at byte address ``inj_addr`` (bits 2:0 ignored), from any port.
``tad_csr_inj_arm`` stays high until the target unit pulses its
``inj_done``. With ``inj_target`` set the accumulator is the target, and
``inj_addr[7:0]`` is the row, ``inj_addr[15:8]`` the channel and the bit
positions count in the 39-bit code word.

DMA
---

``tad_dma`` is ``tad_dma_ctrl`` (address generation, burst split,
outstanding tracking, responses) and ``tad_dma_data`` (R data into the
scratchpad, scratchpad data into W). It takes three kinds of command from
``tad_cmd``:

- read transfers, DRAM to scratchpad, on ``tad_cmd_rd_*``;
- write transfers, scratchpad to DRAM, on ``tad_cmd_wr_*``;
- descriptor fetches of 128 bytes on ``tad_cmd_df_*``.

A transfer is up to three-dimensional: ``planes`` planes of ``lines`` lines
of ``len`` bytes, with separate line and plane strides on each side. The
length and every address and stride are multiples of 16 bytes. Where the line
stride equals the length on both sides, consecutive lines are one contiguous
run and are split into bursts as one line. Bursts are INCR, 16 bytes a beat,
up to ``TAD_AXI_MAX_BEATS`` beats, and never cross a 4 KiB boundary. Up to
``TAD_AXI_RD_OUTST`` read bursts and ``TAD_AXI_WR_OUTST`` write bursts are
outstanding. A write burst's AW is issued only once its data can follow
without waiting on another burst. All data reads use ``TAD_ARID_DATA`` and
return in order; descriptor fetches use ``TAD_ARID_DESC`` and their beats are
steered to ``tad_dma_df_beat`` by RID.

Each direction has its own address generator. A command spends two setup
cycles after it is taken, in which the generator forms the run length of
merged lines (as two 16 x 8 products and their sum) and the DRAM addresses of
the next line and plane. From then on it hands out one burst a cycle into a
two-entry queue, and the walk advances on the queue's registered fill level,
so the AR or AW ready reaches only the queue.

Transfers of one kind complete in the order they were accepted. A read
transfer completes (``tad_dma_rd_done``) when the scratchpad has granted its
last beat; a write transfer (``tad_dma_wr_done``) when its last B response
has returned. ``resp`` gives the worst response of the transfer and
``err_addr`` the address of the first failing burst.

An SLVERR or DECERR stops new data bursts. Every outstanding burst is still
completed: write data is sent for every issued AW, and read data is accepted
and discarded. Bursts stay stopped until ``tad_cmd_dma_abort`` has been
asserted and released. While ``tad_cmd_dma_abort`` is high, queued transfers
are dropped without done pulses and no burst is started; ``tad_dma_idle`` is
high when nothing is queued or outstanding. After an error the failing
transfer completes once its side has drained, and read beats after the first
read error are dropped rather than written. The other direction still
completes any transfer whose bursts were all issued. Descriptor fetches count
toward the read limit, take priority on AR, are refused during an abort and
need a 128-byte aligned address, because their eight beats are one burst.
Zero lengths are never passed to the DMA, because ``tad_cmd`` rejects them.
W beats may precede their AW, as AXI allows. The W FIFO (64 beats) sits in a
``tad_ram_1r1w``; the R FIFO is eight beats of flops. The read FIFO generates residues
at the R channel and the scratchpad checks them; the write FIFO carries the
scratchpad's residues and checks them before W.

Operand fetch and issue
-----------------------

``tad_cmd`` hands ``tad_opf`` tile commands. A command is one pixel tile,
one channel group and one run of K passes. ``tad_opf`` queues at least two,
so the next command's B load overlaps the current command's rows.

A tile is ``rows`` output rows of ``out_w`` pixels (``pixels`` = rows x out_w,
at most 256). Pixel ``q`` of the tile (output row ``oh = oh0 + q / out_w``,
column ``ow = q % out_w``, both kept by counters) uses accumulator row ``q``.
A pass is a kernel tap and a 32-byte channel chunk, ``(kr, kc, chunk)``, with
the chunk varying fastest, then ``kc``, then ``kr``. The command gives the
position of its first pass and the pass count. For pixel ``(oh, ow)`` the
pass reads input pixel

.. code-block:: text

   ih = oh * sh - pt + kr * dh
   iw = ow * sw - pl + kc * dw
   addr = a_base + (ih - band_row0) * a_line_stride + iw * a_pix_stride + 32 * chunk

or a padding row when ``ih`` or ``iw`` is outside the input. All of these
are kept by counters and added strides, with no multiplier in the row path.
A padding row holds the pad value in every element. GEMM is the case
``in_w = out_w = 1``, a 1x1 kernel and stride 1, with one pixel per output
row.

Element ``e`` of chunk ``c`` (32 INT8 or 64 INT4 elements a row) is valid
when ``c x E + e < in_c``. ``tad_opf`` forces every invalid element of A rows,
padding rows included, and of B rows to zero.

The B words of channel ``n`` for pass ``p`` of the run are the 32 bytes at
``b_base + n * b_ch_stride + 32 * (p - first)``. They are loaded through the
B port into the idle half of that channel's per-stage double buffer while the
previous pass runs. The half select travels with each A word through the skew,
so stage s swaps when the first row of the new pass reaches it. A half is
reloaded only after the last row that uses it has left stage 7, which
``tad_opf`` knows from the timeline. With ``load_params`` set, the
parameter block of ``TAD_CHANNELS`` x 8 bytes at ``param_addr`` is read
before the first pass and written into the idle half of the
``tad_ppu`` parameter table, one 256-bit row (four channels) per
``tad_opf_param_valid``. A parameter half is reloaded only after the last
row using it has passed ``t + TAD_PPU_OUT``.

A row is issued when:

- its A row is in the prefetch FIFO (at least 16 rows);
- its B half is loaded;
- for a first-run row or a last-run row, its parameter half is loaded;
- for a pass after the first of the command, row ``q`` of the previous pass was
  issued at least ``TAD_PASS_SPACING`` cycles earlier;
- for a last-pass row of a last run, the output buffer has a credit for every
  entry the row will take.

A row in the last pass of a command with ``last_run`` set goes to the
post-processor. A row in the first pass of a command with ``first_run`` set
is seeded with the bias. Each stall cycle is counted under the first
condition above that blocked it. ``tad_opf_a_release`` pulses once the last A
read of a command marked ``a_release`` has returned, and
``tad_opf_b_release`` once the last B read of a command marked
``b_release`` has returned. At the start of a ``last_run`` command,
``tad_opf`` pushes its tile information to ``tad_ppu`` (which accepts four).

``tad_cmd_flush`` drops queued commands and stops issue. Rows already issued
drain on the timeline. ``tad_opf_idle`` rises once no command is held and the
last issued row has passed ``t + TAD_PPU_OUT``, and the credit count is then
full again.

Array and stage
---------------

``tad_array`` instantiates ``TAD_CHANNELS`` x 8 ``tad_mac`` stages. Stage s
of channel n takes A word s of ``tad_opf_a_word`` (bits ``32s+31:32s``), B
word ``tad_opf_b_word[(8n+s)*32 +: 32]`` and the sum of stage s-1 (the seed
for s = 0), and returns its sum L cycles later. The integer stage multiplies
the four INT8 (or eight INT4) element pairs, each operand signed or unsigned
as configured, adds the products and the incoming value with no truncation
(at least 35 bits) and wraps to 32 bits at the output. It outputs a zero
bypass flag when every product is zero.

Each stage column registers its A word once, checks that register's
transport residue once, and computes the residues of its elements once; the
registered word goes to the multipliers of every channel and the element
residues to every channel's predictor. Each stage checks the transport
residue of its own B word as it registers it. It predicts the residue of its
untruncated sum from the column's A element residues, its B element residues
and the carried residue of the incoming sum, and compares the prediction
with the residue of its own sum. A wrong incoming word under a right carried
residue therefore shows as a residue mismatch, and the stage needs no
transport check of its own on that word. The carried residue of its output
is derived from the prediction with the wrap correction, never from the
output itself. A stage's residue and transport alarms pulse in the cycle its
row leaves the stage; ``tad_array`` ORs them and registers the result, one
cycle after ``tad_array_valid``.

Note the limit of the shared A check. A fault on the broadcast wires between
the column register and one channel's multipliers changes that channel's
product, and the residue check catches it only when the paired B element is
not a nonzero multiple of 3. The unit testbench measures this: of the
injected single-wire faults that changed a sum, about 30% raised no alarm. A
parity check of each stage's A word against the column would close it for
about 0.6% of standard-cell area; it is not built.

Accumulator
-----------

``tad_acc`` is a 256-row 1R1W buffer, one (39,32) SECDED word per channel
value. For a row of a middle pass it reads row ``q`` at issue and presents
the value as the seed at ``t + TAD_SEED_LAT``; for a first-pass row the seed
is the bias of the row's parameter half. The array result of a middle-pass
row (or of a first-pass row that is not also a last pass) is written at
``t + TAD_ACC_WR_LAT``. The result of a last-pass row is not written: it goes
to ``tad_ppu`` at ``t + TAD_ARRAY_OUT + 1``. The bias residue is checked on first-pass seeds. The residue of each value read
is generated at the read and checked, after the array, against the carried
residue of the stage 7 result predicted from it, so a fault in the
read-modify-write path raises ``tad_acc_alm_residue``. A corrected error
raises ``tad_acc_ce``; an uncorrectable one ``tad_acc_ue``.

Post-processor and write-back
-----------------------------

Each ``tad_ppu`` lane requantizes an INT32 value ``x`` of channel ``n`` with
the channel's scale ``S`` (unsigned 16 bits) and shift ``h`` (0 to 47)::

   y = sat((x * S + 2^(h-1)) >> h + zp)      (h > 0, arithmetic shift)
   y = sat(x * S + zp)                       (h = 0)

where ``zp`` is the output zero point, read as signed for signed output, and
``sat`` saturates to the output format and signedness (INT8 or INT4). ReLU
then gives ``max(y, zp)`` and clamp gives ``min(max(y, cmin), cmax)``. INT32
output passes ``x`` unchanged (ReLU gives ``max(x, 0)``; clamp does not
apply). Channels at or beyond ``nvalid`` write zero.

Finished rows go to a 128-entry output buffer of 256-bit entries. A row takes
``ceil(G / 32)`` entries, where ``G`` is ``TAD_CHANNELS`` times the output
element size in bytes (so 1 for INT8 on either build and 4 for INT32 on the
large build). ``tad_ppu_credit`` pulses for every entry whose write-back the
scratchpad has granted. Pixel ``q`` of the tile is written at
``c_base + (q / out_w) * c_line_stride + (q % out_w) * c_pix_stride``, kept
by counters; where ``G`` is under 32 bytes, the word enables select the
64-bit words at bits 4:3 of the pixel address. The last group of a tile (the
one whose information has ``c_done``) also writes zeros to the end of its
32-byte row, so the padded output pixel is written whole. The output buffer
is banked per entry of an INT32 row, so a whole INT32 row enters it in one
cycle. ``tad_ppu_c_done`` pulses when the last
entry of a tile whose information has ``c_done`` set has been granted.
``tad_cmd_flush`` discards the output buffer, the tile information and any
row arriving while the flush is high or within ``TAD_PASS_SPACING`` cycles
after it rises; ``tad_ppu_idle`` waits for that window. Each lane also checks
the residue of its requantization product against ``r(x) r(S)`` from the
carried residue of ``x``.

Command processor
-----------------

``tad_cmd`` fetches the descriptor at the ring head, checks it, configures
the job and runs it; jobs never overlap. A job runs as three engines joined
by counting semaphores, two slots each for A, B and C:

- LOAD fills A bands and B groups (or runs of K passes) with read transfers;
- COMPUTE sends tile commands to ``tad_opf``;
- STORE empties C slots with write transfers.

COMPUTE sends a command only once its A and B slots are full and, for a last
run, a C slot is free. Each engine uses its slots in the order 0, 1, 0, 1.
COMPUTE takes a C slot at the tile's first last-run command and holds it
until the command with ``c_done``; STORE frees it on its write done. A B run
in a slot has a channel stride of 32 R bytes (a shorter last run keeps it),
with the parameters after the last channel; the parameters come with the
first run of each group in each tile, as a transfer of their own, and a
whole-group run is one transfer of the group. An A band is one transfer of
whole input rows when the input is one pixel wide or its pixel stride equals
the padded pixel, and a 3-D transfer otherwise. An A or B slot is full when the read transfer that
fills it has completed, and free again on the ``release`` pulse of the last
command that reads it. A C slot is full on ``tad_ppu_c_done``. A resident
tensor needs no slot. When the B staging region holds every group of the
layer, B is loaded once for the job. The loop order is pixel tile outer,
channel group inside it and K runs innermost.

LOAD and STORE count their own outstanding transfers and issue a new one only
while that count is below the depth of the record that says what each
outstanding read fills. The DMA can accept a transfer in the cycle its
previous done is still on its way to ``tad_cmd``, so its ready alone does not
bound the record.

A job ends once every tile has been written, every write transfer has
completed, every A and B slot has been released (``tad_opf`` is idle) and
every C slot is free,
and ``TAD_JOB_END_HOLD`` further cycles have passed with no safety event. An
event in that window fails the job. Waiting for the releases matters: the
release of a job's last B slot can arrive after its last C tile is done, and
it must not be counted in the next job.

During an abort every done, release and ``c_done`` is expected and dropped.
The abort ends only when ``tad_opf``, ``tad_ppu`` and the DMA are all idle,
so nothing from the aborted job reaches the next one.

Minimum full-rate pass length
-----------------------------

A B half can be reloaded only once the last row of the pass before the
previous one has left stage 7, and the reload takes ``TAD_CHANNELS`` reads
plus the scratchpad latency. A pass therefore runs at one row per cycle only
when it has at least ``TAD_ARRAY_OUT + TAD_CHANNELS + 6`` rows: 89 on the
large build and 73 on the small. Shorter passes are correct but stall on B
(and, below ``TAD_PASS_SPACING`` rows, on the pass spacing). We accept this
rather than pay for a third weight buffer, because the layers we target have
passes of a hundred rows or more.

Safety mechanisms
-----------------

Every mechanism reports into ``tad_safe``. A corrected ECC error raises
``alarm_ce``; anything uncorrectable raises ``alarm_ue`` and aborts the
running job.

=====================================  =====================================================
mechanism                              covers
=====================================  =====================================================
SECDED (72,64) per scratchpad word     scratchpad storage
SECDED (39,32) per accumulator value   accumulator storage
mod-3 transport residue per word       words in flight between ECC decode and use: DMA
                                       FIFOs, A FIFO, skew registers, the A register of
                                       each stage column, B buffers and stage B
                                       registers, accumulator seed, PPU input,
                                       write-back data
mod-3 residue of each integer stage    the untruncated sum (products and incoming value),
                                       predicted from the operand words and the carried
                                       residue only
accumulator read-modify-write residue  the path from the accumulator read through the
                                       array to the accumulator write and the PPU input
PPU multiplier residue                 the requantization product
abort watchdog                         an abort drain that never ends (fatal state)
=====================================  =====================================================

No mechanism covers, in this release:

- ``tad_cmd`` and ``tad_dma_ctrl``, whose delayed lockstep copies are not
  built yet;
- the address and issue control of ``tad_opf`` and the write address control
  of ``tad_acc`` and ``tad_ppu``, and the RAM address decoders: a wrong
  address reads or writes a valid code word. The planned fix extends the
  lockstep to this logic and folds the word address into the check bits of
  both RAMs;
- the PPU shift, rounding, zero point, saturation and activation after the
  checked multiply;
- part of the A broadcast wires after the column register (see Array and
  stage);
- the floating-point alignment, addition, normalization and rounding (the
  floating-point path is not built);
- the CSR block, the reset synchronizer and ``tad_safe`` itself;
- in the fatal state, the completion of bursts already accepted on
  ``m_axi``: the planned independent burst tracker is not built.

Model checking
--------------

Two Murphi models in ``model/`` check the protocols above before and beside
the RTL (``make model``, outside CI, each under a second):

- ``slots.m``: one job of three pixel tiles and two channel groups with every
  combination of resident and DRAM tensors (B streamed or loaded once), the
  LOAD, COMPUTE and STORE engines, two slots per operand, in-order DMA
  completion, the ``tad_opf`` command queue, ``tad_ppu`` write-back and an
  abort at any point. Messages travel through channels, so a unit can look
  idle while its last message is still on the way. It checks slot ownership
  (no load over a slot in use, no write-back into a slot being stored), data
  (each command reads the band and group it was meant to), order (tiles
  stored in order, none twice), that every message is expected in the state
  that receives it, that the engine is quiet after the job or the abort, and
  deadlock.
- ``pass.m``: the pass pipeline cycle by cycle for three commands of two
  passes of three rows, with the accumulator read at issue and written after
  the array, the B double buffer, the parameter double buffer, the
  pass-spacing interlock and the output credits with a bounded write-back
  grant. The only stalls are those of the issue rule. It checks that each
  accumulator read sees the previous pass's write, that no B or parameter
  half is reloaded under a row that still needs it, that the output buffer
  never overflows, and that issue never waits without bound.

The models forced the two rules at the top of this section (the bound on
outstanding transfers and the job end after every release); both came out of
counterexamples. Each model was also run with the spacing shortened, the B
and parameter reload rules weakened and the credit check removed, and it
flagged every one.

The models leave out data values, DMA burst splitting and error responses
(an abort stands for every error), K runs (a run holds a B slot exactly as a
group does), the scratchpad arbitration (a grant within a bound) and the
A prefetch (a row is ready or not). Their sizes are the smallest at which
loads, releases and stores of neighbouring tiles meet.
