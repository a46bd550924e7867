Tadcaster-NPU microarchitecture
===============================

The engine is a weight-stationary systolic array of ``TAD_CHANNELS`` channels,
each a chain of eight ``tad_mac`` stages. One 256-bit A row is issued per
cycle and broadcast, word by word, to the stages of every channel; each
channel holds its own stationary B words and produces one output column. The
row feeding the array comes from the scratchpad through ``tad_opf``, the
running sums live in ``tad_acc`` between K passes, and the last pass goes
through ``tad_ppu`` back into the scratchpad. ``tad_cmd`` turns descriptors
into DMA transfers and tile commands, and ``tad_safe`` turns ECC, residue
and lockstep events into alarms and aborts. ``tad_res`` collects the residue
alarms and runs the start-up self-test. ``tad_top`` holds the units of the
figure and ``tad_res``, the reset synchronizer and the wiring between them,
and no logic of its own.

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

The stage latency ``TAD_L`` is 8 cycles for every format. We fixed it from
the floating-point path, which needs the element decode, the significand
multiply, the exponent compare, the alignment and compression of the terms,
a wide add, the leading-zero count, the normalize shift and the rounding
increment. At the slow corner each of these steps takes most of the 2.5 ns
cycle once it sits in the array, so none shares a cycle with another wide
step. At 6 cycles the stage missed the clock by 144 ps on the small build
and by 305 ps on the large build (``make synth``). At 8 cycles both builds
meet the clock with no failing endpoint. On the tree of this release
``make synth-small`` gives a worst raw slack of +77.1 ps, outside the array,
and +249 ps on the worst path into the array. ``make synth-large`` gives
+60.9 ps, outside the array, and +123 ps into the array. The stage on its
own had +545 ps, on the significand multiply (the synthesis script of
``make synth`` run by hand with ``tad_mac`` as the top, which no make target
does). The integer path has its sum by s4 and carries it to the same
output register.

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

With L = 8 the latencies are:

====================  ======  ==========================================================================
latency               cycles  made of
====================  ======  ==========================================================================
``TAD_SEED_LAT``      3       accumulator read, read register, seed register
``TAD_ARRAY_OUT``     67      ``TAD_SEED_LAT`` + 8 x L
``TAD_ACC_WR_LAT``    69      ``TAD_ARRAY_OUT`` + 2 (capture and RAM write registers)
``TAD_ELEM_WR_LAT``   10      ``TAD_SEED_LAT`` + ``TAD_ELEM_LAT`` (7), the lane result at the write port
``TAD_PASS_SPACING``  71      ``TAD_ARRAY_OUT`` + 4
====================  ======  ==========================================================================

The pass-spacing distance ``TAD_PASS_SPACING`` is the least number of cycles
between the issue of row m of pass k and the issue of row m of pass k+1. A
pass of at least ``TAD_PASS_SPACING`` rows never waits on it. It must exceed
``TAD_ACC_WR_LAT``. Row m of pass k is written into the RAM in cycle t + 69
and a read sees the new word from cycle t + 70 on, while row m of pass k+1 is
read at t + 71 at the earliest, which leaves one cycle of margin. A lane
result is at the write port at t + 10 and in the RAM from t + 12 on.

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
3. the other requesters in the fixed order WB, B, DMA, corrected write-back;
4. the background scrub, only when none of the others asks for the pair.

A requester's age counts the cycles its current request has waited and
clears on its grant. A port other than A therefore waits at most
``TAD_SPM_AGE_LIMIT`` + 4 cycles for a grant (the limit, then at most three
older aged requesters ahead of it in the same pair), and the A port at most
4 cycles, because only aged requests beat it and each of them then
restarts its age. These bounds count the cycles in which the reads are not
held for the corrected write-back queue (below), and a read keeps its age
while it is held. With the holds included, an A read waits at most 148
cycles and any other port's request at most 592. A corrected write-back is cancelled when any port is
granted a write to the same 64-bit word after the read that found the error,
so stale data can never overwrite newer data. A read granted after a write to
the same word, in any port, returns the new data.

The grant outputs of the four ports do not come from the pair arbiters. Each
port has its own copy of the arbiter (``tad_spm_arb``), which sees the port's
request and every other request on the same pair, and that copy's grant of the
port equals the pair's. Two rows share a pair when the hash of their XOR is
zero, so an address input reaches a grant output through one XOR, the hash and
the arbiter, with no pair decode and no OR over the eight pairs. The pair
arbiters steer the RAM inputs, and the scratchpad checker asserts in every
cycle that each port's grant equals the OR of its pair grants.

The (72,64) code keeps data in bits 63:0 and check bits in 71:64. The data
columns of the check matrix are the 56 weight-3 vectors of 8 bits in
lexicographic order followed by the eight rotations of 0x1F, and check bit
``j`` has the column ``1 << j``, so every column is distinct and of odd
weight.

Every corrected word of a read is written back through the corrected
write-back queue ``tad_spm_cwb``. Its ``TAD_SPM_CWB_ENTRIES`` (12) entries
each hold one row: the pair and line, a mask of the words to write and the
corrected code word of each (the decoder's ``dec_code``). Each reading port pushes at most one entry
per cycle, with all the corrected words of its read, up to four for an A or
B row and two for a DMA beat, which sit at their own words of the row. The
reads of DMA, A and B that decode in one cycle can therefore take three
entries, and they take the free entries in that order. The oldest entry with
a word left requests its pair and writes all its words in one grant, through
the pair's word write enables. For example, an A read that corrects words 1
and 3 of a row pushes one entry with mask 1010, and its grant writes both
words.

The cancel rule above applies word by word. A write granted in the two
cycles after the read is still in the pair registers at the push and keeps
its word out of the entry, a later one takes the word out of its entry, and
a word that a live entry already holds is not pushed again.

A read pushes three cycles after its grant, so up to nine reads of DMA, A
and B are between their grants and their pushes at any time. We keep the
queue from overflowing by holding the reads. The
queue counts its busy entries and the reads in flight (the ``valid_s1`` to
``valid_s3`` flags of the three ports) from registers, and while that count
exceeds ``TAD_SPM_CWB_ENTRIES`` - 3 (9) the read requests of DMA, A and B
do not reach the arbiters. Writes are never held. Once a hold starts, it
lasts until the queue is empty and no read is in flight. The count can
therefore never pass 12, and every push finds a free entry. Without
corrections the queue stays empty and the count is at most 9, so a job that
reads no bad word is never held and its timing does not depend on the
queue.

A hold lasts at most ``TAD_SPM_CWB_ENTRIES`` x (``TAD_SPM_AGE_LIMIT`` + 4) +
1 = 145 cycles, because the queue writes one entry per grant and each
entry is granted within ``TAD_SPM_AGE_LIMIT`` + 4 cycles of becoming the
oldest, with only WB and DMA writes competing. After a hold the count starts
from zero and grows by at most three per cycle, so the reads get at least
three cycles of grants before the next hold. A held A read is granted within
those three cycles, since at most the aged B and DMA reads beat it, which
gives 145 + 3 = 148 cycles. Any other read needs at most
``TAD_SPM_AGE_LIMIT`` + 4 cycles without a hold, so it sees at most four
holds, 4 x 145 + 12 = 592 cycles. These waits need a corrected word in most
rows read at full rate, and they cost time only, never data. The scrub keeps
its own write-back registers and does not use the queue. It may take a pair
that a held read asks for, because a held request is not presented to the
arbiters. The code registers have
no reset and keep old rows, so the mask of each entry is kept twice
(``tad_spm_cwb_mask`` and ``tad_spm_cwb_mask_copy``), both copies are set
and cleared together, and a word is written only where both are set. An
upset of either copy alone then writes nothing.

Write residues are checked on the DMA port and, for the enabled words, on the
WB port. When several errors are found in one cycle the report names an
uncorrectable one first, then the lowest port (DMA, A, B), then the lowest
word. Injection applies to DMA and WB writes only, never to the zero-fill or
a corrected write-back.

After reset the scratchpad writes zero data, with the check bits of each
word's own address (see Address folding), into every word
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

The done comes in the cycle after the take and ARM falls one cycle later,
so each target keeps a block of its own that stops a second take of the same
arming. A write of INJ_CTRL must win over both. ``tad_csr`` therefore pulses
``tad_csr_inj_new`` in the first cycle in which the written value is on
``tad_csr_inj_*`` (the cycle after the write takes effect) and ignores a done
that arrives in that cycle, and both targets treat their block as clear while
the pulse is high. For example, with a take in cycle T and an INJ_CTRL write
of ARM 1 taking effect in the same cycle, the done and the pulse meet in
T + 1, ARM stays set, and a write to the target word in T + 1 or later takes
the new injection.

Background scrub
~~~~~~~~~~~~~~~~

``tad_spm_scrub`` (instance ``u_scrub``) walks the rows 0, 1, 2 and so on,
wrapping after ``TAD_SPM_ROWS`` - 1, and reads one row at a time as the
sixth requester of its pair. The arbiter grants it only in a cycle in which
no other requester (A, WB, B, DMA, corrected write-back) asks for that pair,
and it has no age, so it never delays a port and every wait bound above
still holds. The scrub's write-back uses the same slot. The register
``tad_spm_scrub_row`` is SCRUB_ROW.NEXT. It advances at each read grant,
and row r is read on pair ``tad_spm_hash(r)`` at line ``r >> 3``.

A read is requested only when ENABLE is set, the zero-fill is done,
``tad_res_st_busy`` is low, no read is in flight, the write-back of the
previous row has been granted or cancelled, and the read is due. The due
flag is registered from a 16-bit gap counter that restarts at 2 in the
cycle after a grant and saturates at 0xFFFF, so the read becomes due
exactly max(INTERVAL, ``TAD_SCRUB_TURN``) cycles after the previous grant.
On an idle engine with clean rows every read is granted the cycle it is
due. At INTERVAL 0 to 4 that is every 4 cycles, and at INTERVAL 10 every
10. A new INTERVAL takes effect on the read that is waiting.

A read granted in cycle T moves down the scrub's own return path, and no
port sees its data:

=====  ==========================================================================
cycle  event
=====  ==========================================================================
T      read granted, NEXT advances
T+1    the pair registers drive the RAMs, ``tad_spm_scrub_read`` pulses (and
       ``tad_spm_scrub_sweep`` for the last row)
T+2    RAM data of the scrub's pair registered into the scrub
T+3    four ``tad_secded72_dec`` decode the words against their own addresses,
       and the write-back registers are loaded
T+4    write-back requested, ``tad_spm_scrub_ce_count`` out, uncorrectable words
       reported and entered in the table, and the next read possible when
       there is nothing to write back
T+5    ``tad_spm_scrub_ue_count`` and ``tad_spm_scrub_ue_addr`` out
=====  ==========================================================================

So a row with nothing to write costs 4 cycles, and a row whose write-back
is granted at once costs 5 (write-back at T+4, next read at T+5).

The write-back registers hold the corrected code word of each word of the
row (the decoder's ``dec_code``, with the stored folded check bits), a word
mask, and the line ``tad_spm_scrub_wb_line``. The scrub writes only the
masked words, through the per-word write enables of the pair, and never
through the encoders, so an armed injection never applies to it. A word is
dropped from the mask by any write to it granted after the read (DMA, WB or
corrected write-back). A write granted in cycle W is in the pair's
``tad_spm_pair_we_s1`` and ``tad_spm_pair_line_s1`` in W+1, and the scrub
compares those with its row in every cycle from T+1 on. Writes granted in
T+1 and T+2 are collected before the decode, a write in T+3 clears its word
at T+4, and a later one clears it the cycle after its grant. No write can
slip in between, because the scrub's write-back and a port write on the
same pair are never granted in one cycle.

The code registers have no reset and keep the words of earlier rows, so a
second copy of the mask (``tad_spm_scrub_wb_held``), set and cleared with
it, must agree before a word is written. An upset of either copy alone
then writes nothing, where an upset of a single mask could write a
power-up word that decodes as correctable at the target, or an old
corrected word back over newer data of its own address.

SCRUB_CE counts every single-bit word of the read at its decode, whether it
is written back or cancelled. An uncorrectable word is reported (counted in
``tad_spm_scrub_ue_count``, lowest word in ``tad_spm_scrub_ue_addr``)
unless a write to it was granted after the read (checked up to T+3), it is
in the table, ``tad_spm_cwb`` holds a live corrected write-back of it
(``tad_spm_cwb_held``), or it is the injected word. A port correction pushed
in the cycle of the scrub's decode cannot be of the scrub's row, because
the port read behind it was granted in cycle T on another pair. The
checker asserts this.

The table holds ``TAD_SCRUB_UE_ENTRIES`` (8) word addresses with valid bits.
It is looked up at T+3. The report is made at T+4, and at T+5 each
reported word takes the free entry of its rank among the reported words of
the row, so two reported words take the two lowest free entries. The
insert waits a cycle to keep the write check of the report cycle off the
table's allocation path, and a DMA or WB write granted at T+4 keeps its
word out of the table as the entry clear would. A word reported with no free entry is not
entered and is reported again at the next sweep. A DMA or WB write granted
to a word clears its entry a cycle later. Corrected and scrub write-backs
do not clear entries. ``tad_spm_scrub_full`` is high while every entry is in
use. For example, with six entries in use and a row that holds three
uncorrectable words, the first two are entered, all three are reported,
and FULL rises.

When a scratchpad injection is taken, the scrub records that word and
leaves it alone (no write-back, no count, no report) until a port read (DMA,
A or B) or port write (DMA or WB) is granted on it. The record is cleared
from the port's s1 registers, a cycle after that grant, and the write that
took the injection does not clear it.

A self-test, the zero-fill or a cleared ENABLE only stop new reads. The read
in flight and its write-back finish, and the walk resumes at NEXT.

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
has returned. Only good transfers complete, so a done never carries an error.

An SLVERR or DECERR stops new data bursts and starts the error record of its
side, which ``tad_dma_rd_resp`` and ``tad_dma_rd_err_addr`` (or the ``wr``
pair) show from the next cycle on: the response, with bit 1 set while the
record is held, and the address of the failing burst. ``tad_cmd`` takes that
as the job's failure and aborts it. A later DECERR of the same transfer raises
the record's response, also during the abort, and the address stays. The
record clears in the cycle after the failing transfer's last response, or
once nothing is outstanding on its side when the rest of the transfer was
never issued, so it is seen for at least one cycle. Every outstanding burst
is still completed: write data is sent for every issued AW, and read data
is accepted and discarded from the first read error on. Bursts stay stopped
until ``tad_cmd_dma_abort`` has been asserted. While ``tad_cmd_dma_abort``
is high, queued transfers are dropped without done pulses, no burst is
started and no new record starts. ``tad_dma_idle`` is high when nothing is
queued or outstanding and no record is held.

For example, a read whose first beat answers SLVERR at the handshake in
cycle t shows the record in cycle t + 1. ``tad_cmd`` records the failure at
the end of that cycle, the abort is pending and draining from t + 2, and the
DMA sees ``tad_cmd_dma_abort`` from t + 2 as well. The record stays until
the transfer's last beat, and the job ends a few cycles after the last
outstanding beat has been taken. Descriptor fetches count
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
A padding row holds the pad value in every element, or +0 for a float job.
GEMM is the case ``in_w = out_w = 1``, a 1x1 kernel and stride 1, with one
pixel per output row.

Element ``e`` of chunk ``c`` is valid when ``c x E + e < in_c``, where ``E``
is the number of elements in a row: 64 for INT4, 32 for INT8 and FP8, 16 for
BF16 and FP16. ``tad_opf`` forces every invalid element of A rows, padding
rows included, and of B rows to zero. For float jobs this is what keeps stale
bytes out of the sum. An E4M3 pixel of 40 channels, for example, has 24
padding bytes in its second chunk, and one old 0x7F byte (an E4M3 NaN) there
would otherwise turn every output of the pixel into NaN.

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
- row ``q`` of the previous pass was issued at least ``TAD_PASS_SPACING``
  cycles earlier, or that pass had no row ``q``;
- for a last-pass row of a last run, the output buffer has a credit for every
  entry the row will take.

The previous pass is the one issued last, whichever command it belonged
to, and the rule is the same for array and lane jobs. The issue control
keeps the row count of that pass across commands and clears it only on
``tad_cmd_flush``, so after reset or a flush the first pass waits for no
spacing. The rule needs no term for older passes. Row 0 of every pass has
a row 0 in the pass before it, so passes start at least
``TAD_PASS_SPACING`` cycles apart, and a pass starts only after the last row
of the pass before it. Row ``q`` of the pass two back was therefore issued
more than ``TAD_PASS_SPACING`` cycles before any row of the current pass.
Take a K run of 64 rows that follows a run of 16 rows of another tile. Rows
16 to 63 of the K run find no row in the previous pass and go at once, but
the pass that wrote them ended before the 16-row run started, and that run
started at least ``TAD_PASS_SPACING`` cycles before the K run.

An array row writes its accumulator row at ``t + TAD_ACC_WR_LAT``
(t + 69), and the next pass cannot read it before its own issue cycle, at
``t + TAD_PASS_SPACING`` (t + 71) at the earliest. A lane row writes at
``t + TAD_SEED_LAT + TAD_ELEM_LAT`` and would need a spacing of only
``TAD_SEED_LAT + TAD_ELEM_LAT + 1`` (11) cycles, but it takes the same
spacing as an array row. A 1x1 ELTWISE tensor, for example, issues its B
row ``TAD_PASS_SPACING`` cycles after its A row, long after the A row's
lane write. No read of an accumulator row therefore meets a write of the
same row in the same cycle.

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

The sixteen 5x5 sub-products are instances of ``tad_mac_imul``, four per byte
slot (``g_slot[i].u_imul_ll``, ``u_imul_lh``, ``u_imul_hl`` and ``u_imul_hh``:
the low or high nibble of A times the low or high nibble of B). Each input is
a nibble with a sign bit above it, which is the element sign for the high
nibble of a signed operand and for the low nibble of a signed INT4 operand.
The sub-products, the incoming sum and the zero flag are all that the integer
path registers in s2.

The float path is the instance ``u_fp`` of ``tad_mac_fp`` inside each stage,
with ``tad_mac_fp_align`` and ``tad_mac_fp_round`` below it. It shares the
stage's input registers and its s8 output register with the integer path,
and the row's format picks which result is loaded into s8. The format is
registered one-hot in s1 and carried one-hot with the row, copied once per
slot where one register would select a whole window-wide term. Each wide
step has its own cycle:

=====  ==============================  ==============================================
cycle  integer path                    float path
=====  ==============================  ==============================================
s1     B word, incoming sum and         same registers with the incoming flags; the A
       format registered                word comes registered from its column
s2     5x5 sub-products                 element decode, exponent sums, NaN and infinity
s3     sub-products and incoming sum    significand products, largest exponent E, the
       in carry-save form               shift of each term, the candidate term
s4     untruncated sum                  alignment into the window with the sticky bit,
                                        the five terms in carry-save form with group
                                        carry terms, the zero test of the products and
                                        the candidate alone
s5     carried                          carry-propagate sum, or the candidate in its
                                        place
s6     carried                          count of the sum's sign bits
s7     carried                          normalizing shift, sticky bit, rounding step
                                        and sign, exponent field and range checks
s8     output register                  rounding increment and bypass selection into
                                        the output register
=====  ==============================  ==============================================

E4M3 and E5M2 words hold four elements (element i in bits ``8i+7:8i``), BF16
and FP16 words two (element i in bits ``16i+15:16i``). An element with a zero
exponent field is taken as zero, which flushes denormals, and so is an
incoming FP32 value with a zero exponent field. Each slot has its own 11x11
significand multiplier, the instance ``g_mul[i].u_mul`` of ``tad_mac_fp_mul``
in ``u_fp``. FP8 element i uses slot i, and BF16 and FP16 element i uses slot
i of slots 0 and 1. Slots 2 and 3 only ever see FP8 significands, so their
inputs are 4 bits zero-extended to 11. The products are exact.

We take a product's exponent to be the sum of its two unbiased operand
exponents, even when its significand product is 2 or more, because E has to
be known before the multiply ends. The sums are kept in a 10-bit signed
field, so a BF16 product down at 2^-252 is still aligned correctly. The
incoming value keeps its own exponent, and zero terms do not take part. E is
the largest of these exponents, and the window has bit 0 at position E-92
and bit 96 at E+4. With a shift of zero, a product's leading bit lands in
window bit 92 or 93 and the incoming value's in bit 92. Each term is shifted
right by its distance from E (saturated at 127, where the whole term is
sticky), and the bits shifted out are ORed into window bit 0 before the
term's sign is applied. A term that loses bits this way is cut. Five terms
below 2^94 cannot reach 2^97, so the sum is 98 bits signed. A negative term
enters the carry-save layers as its one's complement. The products go
first, and the third layer adds the count of negative products, so that
layer holds the product sum P in carry-save form. The fourth layer adds the
incoming value, whose missing one for the negation takes the free bottom bit
of that layer's carry word, so s5 adds just two words. s4 also registers
the generate and propagate bits of each 8-bit group of the pair, so the s5
add only carries across the twelve lower groups and then within a group.

Cancellation in the window can leave a cut term as most of the sum, of
which the window holds only the top bits and the sticky bit. So when exactly
one term is cut and the others add up to zero, the stage takes that term
alone (the isolated term rule). Two terms that cancel lie within one place
of each other and one of them sets E, while a cut term lies below
2^(E-68), so the candidate is the one of c, p0 and p1 with the smallest
exponent, picked in s2 beside E. In an FP8 row it is always c, because a
product can only be cut when c sets E. s4 registers the candidate's signed
significand on the grid of c's bottom bit, beside the tests of its partners.
For c, P must be zero, which holds exactly when every bit of ``S ^ C``
equals that of ``(S | C) << 1`` for the pair (S, C) of layer 2. s4 ORs these
bits in groups of 8 and s5 ORs the groups. For p0 or p1, c must have the
other product's aligned magnitude and the opposite sign. No other term needs
a test for its cut, because the term that sets E is never cut and a term
that cancels it has no bit below E-24. When the rule holds, s5 takes the
candidate in place of the window sum, with its leading bit where that of a
term of E stands, and its exponent in place of E. s6 to s8 then treat it as
any sum, and the rounding leaves it unchanged because it has at most 24
bits. For example, a BF16 row with the incoming value 0x3F882000
(``1 + 2^-4 + 2^-10``), A word 0 = (``1 + 2^-5``, ``2^-50``) and B word 0 =
(``-(1 + 2^-5)``, ``2^-50``) has p0 = -c and p1 = 2^-100 cut, and the stage
returns 2^-100 (0x0D800000).

The sum's magnitude is normalized to 24 bits with a guard and a sticky bit
and rounded once to nearest even, without forming the magnitude itself. s6
counts the sign bits at the top of the sum, less one, with a tree of counts
over the places where two neighbouring bits differ. That is the leading zero
count of the magnitude, except for a negative power of two, where it is one
more. s7 shifts the sum by the count and rounds the shifted sum as it is.
Negation commutes with the shift, and rounding to nearest even is symmetric
about zero, so for a negative sum the magnitude's rounded mantissa is 2^24
less the shifted sum's, which is the complement of its top 24 bits plus the
complement of its rounding step. A negative power of two, shifted one place
too far, comes out as the carry to 1.0 with the exponent one higher, like
any rounding that carries. For example, the window sum -6 (binary ...11010)
has 95 sign bits, so the count is 94. The shifted sum has the top bits 010
and a rounding step of 0, and the complements 101111...1 plus 1 give
110000...0, which is 1.1 in binary, the mantissa of 6. s7 forms the exponent
field and its range checks for both outcomes and selects by the carry. It
keeps the rounding step apart from the top bits, so s8 only adds them, byte
by byte. The scans behind the s5 add and the s6 count are written in log
depth. The range checks look at the rounded exponent, so a sum that rounds
up to 2^-126 stays normal. A rounded result below 2^-126 becomes a zero with
the sign of the sum, a biased exponent of 255 or more becomes an infinity
with that sign, and an exact zero sum gives +0. For example, a BF16 row with
A = 0x3FC03F80 (1.0 and 1.5), B = 0x40003F80 (1.0 and 2.0) and the incoming
value 0x3F800000 has product exponents 0 and 1, so E = 1, and the stage
returns 5.0 (0x40A00000).

NaN and infinity are settled in s2 and carried beside the datapath, and
they replace the sum at s8. A NaN element or
incoming value, infinity times zero in one slot, or infinities of both signs
give 0x7FC00000 (``TAD_FP32_QNAN``). Otherwise an infinite term gives an
infinity of its sign. E4M3 has no infinity: only exponent 1111 with mantissa
111 is NaN. ``tad_mac_flags`` carries the NaN, infinity and zero flags of the
output word (bits ``TAD_FLAG_NAN``, ``TAD_FLAG_INF`` and ``TAD_FLAG_ZERO``).
They come from the same selection as the word, not from decoding it, and
they travel with the sum to the next stage (``tad_mac_acc_flags``). Stage 0
takes flags that ``tad_array`` decodes once from its seed word, where a zero
exponent field counts as zero. The float path classes its incoming value by
these flags alone and reads the exponent field only for its value, as the
stages of the reference design do (Novel Paradigm in Formally Verifying
Complex Algorithms, section III). On a float row ``tad_res_stage`` decodes the
incoming word again beside the datapath and raises the transport alarm when
the flags disagree with it, so an upset flag between two stages is not
silent. An integer row is not checked this way. An integer row carries only the zero
flag, set when every product of the stage is zero (whatever the sum), and
ignores the flags it receives. The flags of the last stage have no reader
behind the array. The checker ``tad_mac_checker`` asserts for every float
row that the flags are the class of the output word and that the word is
never a denormal, and for every integer row that the infinity and NaN flags
are low. It is bound into every stage in ``tb_mac`` and in the top-level
testbench.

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

The column also registers the parity of the incoming A word beside the word
and sends it to every channel (``tad_mac_a_par_s1`` at the stage). Each stage
compares it with the parity of the word it received (``tad_mac_a_s1``) and
raises its transport alarm on a mismatch. Without this check a fault on the
broadcast wires after the column register would escape the residue check
whenever the paired B element is a nonzero multiple of 3, because the
prediction uses the column's element residues. The parity catches any odd
number of wrong bits in the word a stage receives, so every single stuck wire
up to the stage input. Inside the stage the parity tree and the multipliers
read the same net, and a fault on a multiplier's own input pin is left to the
residue check.

A float row cannot have the residue of its sum predicted, so the checks
change for it. Every significand product is checked instead (``tad_res_fp``):
the residue of each slot of the multiplier output must equal the product of
the residues of its two operand significands, and a mismatch raises the
residue alarm with the row. The expected residues are formed in s2 beside
the multipliers and compared in s3 with the s3 product register, which the
alignment reads too. The product port ``tad_mac_fp_mul_p`` of each
multiplier is therefore the place where a testbench forces a fault
(``tb_mac`` forces each product bit of every slot and format, 396 faults).
The incoming FP32 word is checked whole against its carried residue at s1,
and a mismatch raises the transport alarm. The carried residue of the output
is generated from the output word as it is loaded into s8. The words through the chain and the
accumulator thus carry a residue exactly as INT32 words do.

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
raises ``tad_acc_ce``; an uncorrectable one ``tad_acc_ue``. The row index
and a pass generation bit are folded into the check bits (see Address
folding): the encoder takes them from the captured sideband of the result
and the decoder from the sideband delay line, not from the RAM address ports.

The registers of the result side carry the cycle of an array row in their
suffix: the capture registers (``tad_acc_cap_*_s68``) hold the stage 7
result and its sideband at t + 68, and the RAM write registers
(``tad_acc_wr_en_s69``, ``tad_acc_wr_idx_s69``, ``tad_acc_wr_code_s69``)
write it in cycle t + ``TAD_ACC_WR_LAT`` = t + 69. A lane write passes the
same write registers at t + 11.

After reset ``tad_acc`` writes every row once, one row per cycle, with zero
data, the fold of its own row and generation 1, which is the opposite of the
first writing pass after reset. This start-up fill takes 256 cycles and ends
well inside the scratchpad's zero-fill, before which no row is issued (the
checker asserts it). Without it a row that no pass has written holds unknown
bits, and a read that lands on such a row, because its write was lost or
because the read row is wrong, decodes as anything from a clean word to a
correctable error. With it the fold or the generation makes that read
uncorrectable. Error injection skips the fill writes.

A read of a row in the cycle its write is in the RAM write registers returns
the word before that write, because ``tad_ram_1r1w`` returns the old data on
a read and a write of the same row in one cycle, and so does any earlier
read. The decoder then sees the word of the write before, with its
generation. It flags the word as ``ECC_UE`` when the pass that wrote it came
just before the pass whose write the read missed, and takes it as good
otherwise, so the issue rule must keep every read of a row after its write
(from t + 70 for an array row and from t + 12 for a lane row). In a job that
meets the rule no read ever meets its own write.

The sideband delay line also serves the checks of the row control (see Row
valid, B half and accumulator enable checks). ``tad_acc_stage_due`` tells
``tad_array`` in which cycle each stage column must hand out a row, and
``tad_safe_acc`` builds a second copy of the capture and write enables and
checks the control bits of each row against a parity of their own.

Address folding
---------------

Both RAM codes fold the word address into the check bits, so a word that
comes back from the wrong row is flagged as uncorrectable. The encoder XORs
a fold vector ``F(a)`` into the check bits of a word written at address
``a``, and the decoder XORs ``F(a')`` of the address it meant to read into
the syndrome. At the right address the two cancel, so data, syndromes and
error injection behave exactly as without the fold. A word from another
address (a RAM decoder fault, a wrong bank-pair or word select) leaves the
syndrome ``F(a) ^ F(a')``. ``F`` is linear: address bit ``i`` has a fixed
fold column and ``F(a)`` is the XOR of the columns of the bits set in ``a``.

We chose the columns so that the decoders need no change beyond the XOR:

- every column has even weight, while a single-bit error always gives an
  odd syndrome, so a fold difference is never taken for a correctable error;
- one check bit is set in every column, so a difference in an odd number of
  address bits never cancels, and two distinct columns never cancel either.

A wrong address in one bit, two bits or any odd number of bits is therefore
always uncorrectable. An even difference of four or more bits can cancel.

=============  ===============  ====================================  ==========================
code           address          fold columns, address bit 0 upward    bit set in every column
=============  ===============  ====================================  ==========================
(72,64)        word address,    the 8-bit values of weight 4 with     check bit 7
               byte address     bit 7 set, ascending: 0x87, 0x8B,
               bits 18:3 large  0x8D, 0x8E, 0x93, 0x95, 0x96, 0x99,
               (16 bits), 16:3  0x9A, 0x9C, 0xA3, 0xA5, 0xA6, 0xA9,
               small (14 bits)  0xAA, 0xAC (check bits 71:64)
(39,32)        row, 8 bits      0x21, 0x22, 0x24, 0x28, 0x30, 0x63,   check bit 5 (code bit 37)
                                0x65, 0x66 over code bits 38:32
                                (overall parity in bit 6)
=============  ===============  ====================================  ==========================

For example, a read of word address 0x0012 that gets the word stored at
0x0013 (one stuck decoder bit) gives the syndrome ``F(0x0012) ^ F(0x0013)``,
which is the column of bit 0, 0x87. That has weight 4, so the decoder flags
a double error, returns the data with ``rerr`` and logs ``ECC_UE`` with
syndrome 0x87. A read of 0x0012 that gets the word at 0x0011 differs in
address bits 0 and 1 and gives ``0x87 ^ 0x8B = 0x0C``, weight 2, also
uncorrectable. In the accumulator the
even columns keep the overall parity even while the position part is
nonzero, which the extended Hamming decoder also reports as uncorrectable.
Among random pairs of distinct addresses, about one in 128 cancels in the
scratchpad and about one in 32 of the even differences of four or more bits
in the accumulator.

The zero-fill writes zero data with the fold of each word's address. A
corrected write-back keeps the stored check bits, which already hold the
fold of the same address, so it needs no encoder.

Pass generation
~~~~~~~~~~~~~~~

The accumulator code also folds a pass generation bit, with the column 0x78
(code bits 38 to 35). It keeps the rules above: weight 4, check bit 5 set,
and distinct from the row columns. ``tad_acc`` flips the bit after the last
row of every pass that writes the buffer (``tad_opf_issue_pass_end`` for a
row without ``tad_opf_row_last``), for array and lane rows and across
commands, and carries it in the row sideband beside the row index. A row is
written with the generation of its pass. Every pass that reads the buffer
follows the pass that wrote those rows, so the decoder expects the opposite
of the reading row's own generation. A lane write takes its generation from
the sideband entry ``TAD_ELEM_WR_LAT`` cycles after issue, where its row is.

A write that is lost, or that goes to another row, leaves the intended row
with the word of the write before, which has the other generation. The next
pass reads it with syndrome 0x38 (0x38 XOR the row fold difference if the
word also comes from another row) and flags it as uncorrectable. For
example, take a job of four passes per tile that starts at generation 0.
Passes 0, 1 and 2 of tile 0 write generations 0, 1 and 0, and pass 3 writes
nothing. Pass 0 of tile 1 writes generation 1. If its write of row 11 is
lost, row 11 still holds tile 0's word of generation 0, which pass 1 of
tile 1 reports as ``ECC_UE``.

We count writing passes rather than use the B half select, which also
alternates on every pass. Because a last pass writes nothing, the first
pass of the next tile has the same B half as pass 2 of the previous one, and
the example above would go unseen.

A stale word from another row with the other generation cancels only when
the row difference folds to 0x78, which takes five or more differing row
bits (4 of the 255 differences). The self-test needs nothing new, because
its two passes and every job keep the write-then-read order. The start-up
fill leaves every row with generation 1, so a write lost in the first
writing pass after reset is seen as well.

A misdirected write also puts a good-looking word into the row it hits.
When the faulty row select lasts over a block of rows, each pair of rows
that differ in the flipped bit swaps its words, every row is written, and
the generation sees nothing. So ``tad_acc`` also carries the parity of the
row from issue beside it in the sideband and compares it with the parity of
the RAM write address register (``tad_acc_wr_idx_s69``) on every write. A
mismatch raises ``tad_acc_alm_transport`` one cycle later, which ends the
job with TRANSPORT. That catches any odd number of wrong row bits between
issue and the RAM write port, for array and lane writes alike.

The address fold covers the path from the address registers at the RAM to
the decoder. It does not see a wrong address requested by ``tad_opf`` or
``tad_ppu``, because the right word is then read from the wrong place. In
the accumulator the row parity and the generation cover a write that is
lost or misdirected after issue (the sideband delay line, the capture
register, the write row mux and the RAM write port, and the lane write row
from ``tad_ppu``). A write lost or added by the capture and write enables
is flagged as it happens by ``tad_safe_acc`` (see Row valid, B half and
accumulator enable checks), so the generation is left with the writes lost
inside the RAM wrapper, past the write enable register. The gaps are:

- an even number of wrong row bits passes the parity, and the row that
  wrongly receives the write then reads its wrong value as good. The job
  fails on the event of the row that missed its write, unless every row in
  the fault's reach also received a wrong write (two rows swapped);
- the generation of the stale word is only known when the writing pass
  before the lost write also wrote that row. A row beyond the pixels of the
  previous writing pass (after the short last tile of a job, for example)
  holds a word of either generation, and a write to it lost inside the RAM
  wrapper (its tile row select or a macro's write enable) is seen or not
  depending on the history;
- a fault in the generation bit or its toggle, on its own, can only raise
  uncorrectable events on good data (or none, between jobs).

A wrong address together with a single-bit error in the same word can give
an odd syndrome that matches a column and is miscorrected; that takes two
independent faults.

``make unit-spm-large`` forces the line register of one bank pair to each
line-address bit flipped in turn, and the read select of a port to each
bank-pair bit flipped, and expects an uncorrectable event with the fold
difference as syndrome. The top test ``scrub_misdirect`` holds the line of
the scrub's write-back at zero while the scrub corrects a word of row 42, so
the corrected code word lands in row 7, line 0 of the same pair. A job that
then reads row 7 must end with ECC_UE, and a port read of row 42 still
finds its word correctable. In the accumulator the top tests use three fault
sites, and each expects the job to fail with the stated cause and the
retried job to be correct:

========================  ==============================================  =========
test                      fault                                           cause
========================  ==============================================  =========
``addr_fault_acc``        bit 0 of the write row (``tad_acc_wr_idx``)     TRANSPORT
                          flipped for 64 cycles
``addr_fault_acc_lost``   the tile row select of the RAM write flipped    ECC_UE
                          for one cycle in the first pass of tile 1, so
                          the write lands 128 rows away
``addr_fault_acc_rd``     bit 0 of the line address at the RAM read port  ECC_UE
                          flipped for 64 cycles
========================  ==============================================  =========

No test flips an even number of write row bits, because the fault hooks of
the testbench flip one bit.

Every value is handled as a 32-bit word, so FP32 sums and the FP32 bias pass
through the buffer, the ECC and the residue checks exactly as INT32 values
do. For a float job the stage carries the residue of its own output word,
which is what the check after the array compares.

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

For a float job the lane takes the FP32 sum through ``tad_ppu_fp`` instead,
in the same six cycles, so ``TAD_PPU_LAT`` does not depend on the format. The
requantization multiply still runs, with a scale of one and no shift, and its
result is dropped.

=====  ====================================  ============================================
cycle  integer path                          float path
=====  ====================================  ============================================
1      input register, transport check       the same register
2      four partial products (x by bytes)    ReLU or clamp
3      product                               exponent in the output format, shift amount
4      shift by ``h - 1``                    significand shift with guard and sticky
                                             bits, exponent field placed
5      rounding, clamp to 12 bits            rounding increment added
6      zero point, saturation, activation    overflow, saturate bit, NaN and sign
=====  ====================================  ============================================

The activation compares the sum with ``cmin`` and ``cmax`` as numbers, with
-0 equal to +0. ReLU gives +0 for -0 as for any sum not above zero, while
clamp keeps a -0 that lies inside its bounds. With ``cmin`` above ``cmax``, clamp gives ``cmax``
for every value, as ``min(max(x, cmin), cmax)`` does. A NaN passes both.

The conversion keeps the magnitude as one word of exponent and fraction
fields and adds the rounding increment to that word. A carry out of the
fraction then raises the exponent by itself, and a subnormal that rounds up
becomes the smallest normal number with no special case. A sum below the
output's normal range gets a longer shift and comes out as a subnormal or a
signed zero. Overflow is a rounded code beyond the largest finite one, and an
infinity lands there too because of its exponent. For example, FP32
0x3F808001 (1 + 2^-8 + 2^-23) becomes BF16 0x3F81, because the dropped bits
are more than half an ulp, while 0x3F808000 is a tie and stays at the even
0x3F80. FP32 output runs the same path with nothing to round. It passes an
infinity unchanged whatever the saturate bit says, and a NaN leaves as
0x7FC00000.

Finished rows go to a 128-entry output buffer of 256-bit entries. A row takes
``ceil(G / 32)`` entries, where ``G`` is ``TAD_CHANNELS`` times the output
element size in bytes (so 1 for INT8 or FP8 on either build, and 2 for BF16
or FP16 and 4 for INT32 or FP32 on the large build). A 16-bit row fills
whole entries on both builds. ``tad_ppu_credit`` pulses for every entry
whose write-back the scratchpad has granted. Pixel ``q`` of the tile is
written at
``c_base + (q / out_w) * c_line_stride + (q % out_w) * c_pix_stride``, kept
by counters; where ``G`` is under 32 bytes, the word enables select the
64-bit words at bits 4:3 of the pixel address. The parity of the address
bits that the row uses (bits ``TAD_SPM_ROW_AW + 4`` to 3) is taken as they
leave the counters and travels with them through the six lane stages. At
the buffer write the parity of the two word-select bits is taken out, and
what is left is compared with the parity of the row address that the
buffer takes, a cycle before the alarm (``tad_ppu_alm_transport``). The
parity, its pipe and the compare sit in ``tad_safe_row_parity``, which
``tad_ppu`` feeds with the counters' row bits and the buffer write. The
lockstep copies of ``tad_ppu_pix`` and ``tad_ppu_wb`` both see this pipe
through the same wires, so the parity is its only check. The last group of a tile (the
one whose information has ``c_done``) also writes zeros to the end of its
32-byte row, so the padded output pixel is written whole. The output buffer
is banked per entry of an INT32 row, so a whole INT32 row enters it in one
cycle. ``tad_ppu_c_done`` pulses when the last
entry of a tile whose information has ``c_done`` set has been granted.
``tad_cmd_flush`` discards the output buffer, the tile information and any
row arriving while the flush is high or within ``TAD_PASS_SPACING`` cycles
after it rises; ``tad_ppu_idle`` waits for that window. Each lane also checks
the residue of its requantization product against ``r(x) r(S)`` from the
carried residue of ``x``. On a float job that check sees only the multiply
by one, and nothing checks the activation or the conversion.

Depthwise and element-wise lanes
--------------------------------

DWCONV and ELTWISE rows do not go through the array. ``tad_opf`` issues them
on the same timeline and with the same sideband as array rows, but marks
them with ``tad_opf_row_lane``, keeps ``tad_opf_stage_valid`` low and hands
the row to ``tad_ppu`` instead. There, ``TAD_CHANNELS`` element lanes
(``tad_ppu_elem``) each take one byte of the row, combine it with the seed
that ``tad_acc`` reads for the row as usual (the bias on a first pass), and
either write the result back to the accumulator or, on a last pass, hand it
to the requantizer of the same channel. The lanes therefore reuse the pass
loop, the accumulator and the output path, and only the place where a sum is
formed changes.

Lane ``n`` reads byte ``lane_base + n`` of the row, where ``lane_base`` comes
with the tile command and is 16 for the odd groups on the small build and 0
otherwise. ``tad_cmd`` points the command's A base at the group's own chunk
and gives it one chunk per pass, so the address generator, padding rows and
the element mask work exactly as for CONV.

=====  ==========================================  ==========================================
pass   depthwise (``cfg_mode`` 1)                  element-wise (``cfg_mode`` 2)
=====  ==========================================  ==========================================
first  ``bias + w x a``, to the accumulator        ``sa x (a - za)``, to the accumulator
                                                   (the seed is ignored)
other  ``seed + w x a``, to the accumulator        none
last   ``seed + w x a``, to the requantizer        ``op(seed, sb x (b - zb))``, to the
                                                   requantizer with scale 1 and shift ``h``
=====  ==========================================  ==========================================

A depthwise pass is one kernel tap. For pass ``p`` of a command, ``tad_opf``
reads channel ``n``'s 32-byte weight row at ``b_base + n x b_ch_stride``
(the stride is 32) and sends the word holding byte ``p``, with its residue,
on the lane weight bus into the idle half of a two-half register of one
byte per channel. The half select travels with the row as for B words, and
a half is reloaded under the same rule as a B half, which is later than the
lanes need. An element-wise group is two commands of one pass each: the first
run reads A and the second reads B through the A port, and neither loads B
words or parameters. ``tad_opf`` waits for neither, and the second command's
``a_release`` frees both the A and the B slot.

Each lane computes ``m = c x d`` in a 17 x 10-bit signed multiplier, with
``c = w, d = a`` for depthwise and ``c = s, d = x - z`` for element-wise, and
then combines ``m`` with the seed: an add, a subtract, a maximum, a minimum, a
pass of ``m`` alone, or the 27 x 26-bit product for the element-wise
multiply. Results wrap to 32 bits.

=====  ========================================================================
cycle  lane step, after the lane bus and the seed arrive together at ``t + TAD_SEED_LAT``
=====  ========================================================================
1      input registers, byte select, weight read, transport checks of the row and weight words
2      ``d`` and ``c`` formed, operand residues
3      two halves of ``c x d``, split at bit 5 of ``d``
4      product ``m`` (``tad_ppu_elem_prod_s4``, 27 bits), product residue check
5      add, subtract, maximum, minimum or pass, or the eight partial products
6      partial products added per seed half, difference check of a maximum or minimum
7      kept word of the product, or the result of step 5 passed through the same
       adder, straight into the lane output (``TAD_ELEM_LAT`` = 7), residue of
       the bits above the kept word
8      result residue check
=====  ========================================================================

The 17 x 10-bit multiply takes two cycles because in one cycle it missed
timing by 75 ps in a synthesis of ``tad_ppu`` alone on the large build (the
synthesis script with ``tad_ppu`` as top). Cycle 3 multiplies ``c`` by the
low five bits of ``d`` (unsigned) and by the high five (signed), and cycle 4
adds the two halves. To keep ``TAD_ELEM_LAT`` at 7, the kept-word adder
feeds the output register directly and the result check compares in cycle 8,
one cycle after the result has left the lane. The carried residue that
leaves with the result is formed in cycle 7 from registers only (the
prediction less the residue of the bits above the kept word and of the
adder's carry), so it never waits on that adder. The two bits of a sum above
bit 31 matter only to the residue checks, so the lane adds 32 bits in cycle
5 and the checks form those two bits in cycle 6 from bit 31 of the
registered sum and the top bits of both operands.

The element-wise product is spread over three cycles. Cycle 5 multiplies
the halves of the seed (14 and 13 bits) by the quarters of ``m`` (7, 7, 6
and 6 bits) in eight small multipliers, cycle 6 adds them into the low and
the high half of the seed times ``m``, and cycle 7 adds those two into the
32-bit word the lane keeps. The high half starts at bit 14, so that adder
is 18 bits long. The result check needs the residue of the whole 53-bit
product, so ``tad_res_elem`` adds the 21 bits above the kept word in cycle 7
for the check alone, beside the kept-word adder, and adds that adder's
carry out to their residue in cycle 8. The product is below 2^51 in
magnitude, so the carry never wraps those 21 bits. We split the product
this way because the partial products of the thirds of ``m`` missed
timing in the synthesis of the large build (``make synth-large``), and the
whole 53-bit add after the partial sums was the next path behind them.

A lane result goes to the accumulator at ``t + TAD_SEED_LAT + TAD_ELEM_LAT``
on ``tad_ppu_lane_wr_*``, or into the requantizer pipeline in the same cycle.
Because that is far earlier than ``t + TAD_ACC_WR_LAT``, the pass-spacing
interlock, the output-buffer credits and the parameter and weight reload
rules all hold unchanged for lane rows.

The residue predictors and checkers of a lane sit in ``tad_res_elem``, which
``tad_ppu_elem`` instantiates and feeds with its operands and intermediate
values. The weight word check and the residues of the stored weight bytes
sit in ``tad_res_weight`` inside ``tad_ppu_weight``, the residues of the
element-wise constants in ``tad_res_elem_cfg`` and the lane alarms and
self-test pulses in ``tad_res_elem_alarm``. In the same way the parameter
row check and the residues of the stored biases and scales sit in
``tad_res_param`` inside ``tad_ppu_param``, and the input check and
multiplier check of each requantizer lane in ``tad_res_requant`` inside
``tad_ppu_lane``. Nothing in those six modules forms a result, so the
synthesis area report can count them as safety logic.

Every lane predicts its residues. The product must match ``r(c) r(d)``; a
sum must match the carried residue of the seed (``tad_acc_seed_res``) plus
or minus ``r(m)``, corrected by one for each wrap of 2^32 because
``2^32 mod 3 = 1``; the element-wise product is checked whole, before its low
32 bits are kept; a maximum or minimum must match the residue of the operand
it chose, and the sign of the residue-checked difference ``seed - m`` must
agree with the choice. Each stored weight byte keeps its own residue, checked
at every read. The row and weight words are checked against their transport
residues on arrival, the selected byte against the residues of the checked
word's bytes, and the seed against its carried residue where it enters the
arithmetic. The sideband of both buses is checked too (see Lane bus
checks). Product, sum and difference mismatches raise
``tad_ppu_alm_residue``; row, byte, weight, seed and sideband mismatches raise
``tad_ppu_alm_lane_transport``, which ``tad_res_alarm`` holds back while the
self-test runs. ``tad_acc`` checks every lane write word against
``tad_ppu_lane_wr_res`` before it encodes it (``tad_acc_alm_transport``), and
it skips its bias residue check on lane rows, because an element-wise first
pass may see a parameter half that was never loaded. The requantizer then
checks its own multiply against the lane's predicted residue, so a fault
between the lane and the requantizer is caught too. ``tad_ppu`` forms the
residues of the element-wise scales and zero points from the values it
receives, so a fault in its own copy of those constants is not caught.

``tad_acc`` also hands the lanes the uncorrectable flag of every seed word
(``tad_acc_seed_ue``). A seed with a double-bit error can be any word, and
one wider than the 27 bits that the element-wise product takes misses the
prediction of the result check. The lane therefore skips that check for a
multiply on such a seed. The job then ends with ECC_UE alone, as an array
job does, and every other lane check still runs on that row.


=================================  ======  ===========================================================
signal                             width   meaning (valid at ``t + TAD_SEED_LAT`` unless noted)
=================================  ======  ===========================================================
``tad_cmd_cfg_mode``               2       0 array job, 1 depthwise, 2 element-wise (job constant)
``tad_cmd_cfg_ew_op``              3       element-wise operation (job constant)
``tad_cmd_cfg_ew_sa``, ``_sb``     16      element-wise scales (job constants)
``tad_cmd_cfg_ew_za``, ``_zb``     8       element-wise zero points (job constants)
``tad_cmd_cfg_ew_shift``           6       element-wise shift, 47 at most (job constant)
``tad_cmd_cfg_ew_*_res``           2       residue of ``sa``, ``sb``, ``za`` or ``zb`` read as unsigned (job constants)
``tad_cmd_tile_lane_base``         5       byte of the row taken by lane 0 (tile command field)
``tad_opf_row_lane``               1       at ``t``, with ``tad_opf_row_valid``: a lane row
``tad_opf_lane_valid``             1       a lane row
``tad_opf_lane_first``, ``_last``  1       first pass of a first run, last pass of a last run
``tad_opf_lane_idx``               8       accumulator row (pixel of the tile)
``tad_opf_lane_psel``              1       parameter half
``tad_opf_lane_end``               1       last row of a last-run command (as ``tad_opf_row_end``)
``tad_opf_lane_wsel``              1       weight half
``tad_opf_lane_base``              5       ``lane_base`` of the row's command
``tad_opf_lane_row``               256     the row, after the element mask and padding
``tad_opf_lane_row_res``           16      its word residues
``tad_opf_lane_check``             2       copy of ``tad_opf_lane_valid`` (bit 1) and parity of the sideband (bit 0)
``tad_opf_lane_w_valid``           1       weight word, any cycle
``tad_opf_lane_w_half``            1       half written
``tad_opf_lane_w_ch``              CH      channel written
``tad_opf_lane_w_byte``            2       byte of the word that is the tap weight
``tad_opf_lane_w_word``            32      weight word
``tad_opf_lane_w_res``             2       its residue
``tad_opf_lane_w_check``           2       copy of ``tad_opf_lane_w_valid`` (bit 1) and parity of half, channel and byte (bit 0)
``tad_ppu_lane_wr_valid``          1       at ``t + TAD_SEED_LAT + TAD_ELEM_LAT``: accumulator write
``tad_ppu_lane_wr_idx``            8       accumulator row
``tad_ppu_lane_wr_data``           32 TC   one word per channel
``tad_ppu_lane_wr_res``            2 TC    their residues
``tad_acc_seed_ue``                TC      seed word uncorrectable, one bit per channel
=================================  ======  ===========================================================

For a lane row ``tad_acc`` reads and seeds as for an array row, but it does
not write the array result or forward it to ``tad_ppu``; it writes
``tad_ppu_lane_wr_data`` instead. ``tad_ppu`` also takes ``tad_acc_seed``
and ``tad_acc_seed_res`` and the signedness of A and B.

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
the padded pixel, and a 3-D transfer otherwise. The walker clips a tile's
band to the input rows. A tile that reaches no input row, in the top or the
bottom padding, gets row 0 as a band of one row, because every transfer
moves at least one row and a row past the tensor may be unmapped or belong
to someone else. Its taps all read the pad value. An A or B slot is full when the read transfer that
fills it has completed, and free again on the ``release`` pulse of the last
command that reads it. A C slot is full on ``tad_ppu_c_done``. A resident
tensor needs no slot. When one B slot holds every group of the layer
together (the rule of the interface's Tiling section), B is loaded once for
the job. The loop order is pixel tile outer,
channel group inside it and K runs innermost.

A B loaded once comes in two transfers when A streams and the layer has more
than one group. The first group goes out ahead of the first A band and the
other groups right after it, and each transfer counts one B fill. COMPUTE
takes the first fill with its first command and the second with its first
command of another group, so the first tile starts as soon as its own weights
and band are in. On the 28x28x32 to 64 convolution of ``conv_util`` this
starts compute about 800 cycles earlier, because the DMA no longer waits for
the second group's 9.5 KiB before the first band.

STORE adds the tile stride to its DRAM address over two cycles, the low 20
bits and their carry first. A store never follows the previous one in the
next cycle, because its request is still on offer then, so the address is
always complete when it is used.

Lane jobs use the same engines. For a DWCONV group, COMPUTE sends one
command of ``kh x kw`` passes with one chunk per pass. Its A base points at
byte ``32 x floor(g x TAD_CHANNELS / 32)`` of the pixel, its ``in_c`` is the
channel count left from the start of that chunk (32 at most), and its
``lane_base`` is ``(g x TAD_CHANNELS) mod 32``. B points at the group's
weight rows with a channel stride of 32 and the parameters 32 x
``TAD_CHANNELS`` bytes further on, and the K run field of the descriptor is
ignored. An ELTWISE group is two commands with a 1x1 kernel and one pass
each, addressed like a DWCONV chunk. The first reads A, and the second reads
B with A's strides (the B slot's own strides when B is staged), has its
kernel position at zero and carries no B or parameter address. B in DRAM is
loaded as a band after each A band, into the B slot, and COMPUTE takes the
A and B slots together at the tile's first command and holds both until the
release of its last command.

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

``tad_cmd_check`` checks the descriptor in the cycles between the last
descriptor beat and the job start. It decodes the fields (three cycles),
forms its 19 products with one shift-and-add multiplier, and sums and
evaluates them (five cycles). Each product takes one cycle more than the bit
length of its multiplier, so 19 to 323 cycles, and the check reports
(``tad_cmd_chk_done``) 29 to 333 cycles after the cycle of the last beat.
A failure event in the check state moves the job to the abort state, and
``tad_cmd_aborting`` drops the check in flight, so a software abort in any
cycle up to and including the report ends the job with ABORT (in the cycle
of the report by the priority of causes). Once the check has failed its
cause is recorded first, and a later abort keeps it.

During an abort every done, release and ``c_done`` is expected and dropped,
and the slot counts of the three semaphores are held at their start values
(both slots free, none full) for as long as ``tad_cmd_aborting`` is high.
The abort ends only when ``tad_opf``, ``tad_ppu`` and the DMA are all idle,
so nothing from the aborted job reaches the next one. In the fatal state the
abort ends without waiting for them, because no job can start before a reset
and the burst tracker completes the bus. A self-test requested then waits
out the rows still in flight (see Start-up self-test).

Failure events are taken in one priority order each cycle, and the first one
of the job is recorded with its cause, address and detail. An AXI error of a
data transfer is the DMA's error record (see DMA), which is a register, so
the path from ``m_axi`` to the recorded failure has a flop on the way and the
failure is recorded in the cycle after the response's handshake. While the
recorded cause is RD_SLVERR or WR_SLVERR, a record of the same side that
rises to DECERR turns it into RD_DECERR or WR_DECERR with detail 3 and the
first burst's address.

An abort is pending (``tad_cmd_abort_pending``) from the cycle after the job
records its first failure until the job ends: while a fetch waits for its
last descriptor beat, while the abort state waits for its cause, and through
the drain. ``tad_safe`` counts the abort watchdog over exactly these cycles
and makes the engine fatal at ``TAD_ABORT_WATCHDOG``. In the fatal state the
fetch states go to the abort state without their beats, and the abort state
drains for its three cycles and ends whatever a fetch still owes, so the job
always ends once the watchdog has expired. Such a job may end before its
descriptor has arrived, and the descriptor registers have no reset, so the
report takes the tag and the interrupt request bit only once all eight beats
of the job's own fetch have arrived with no error response, and gives zero
otherwise. A fetch with an error response on any beat thus reports tag 0,
as a DESC_RD job must. Without that,
the first job after a reset would report an unknown tag, and the two copies
of the lockstep would disagree on it. In ``fetch_abort_watchdog`` the
descriptor read takes 6,000 cycles and software aborts the job while it
waits. The job ends with ABORT about 4,100 cycles after the abort, with
WATCHDOG logged and the engine fatal, and the late beats are then taken by
the burst tracker.

The fetch keeps the ring index of its job from the fetch request on. The end
report gives it as ``tad_cmd_job_index``, and while a job is open it is
``tad_cmd_cur_index``, the index that the error log takes for a safety event.
A rising ENABLE puts the head at zero and marks the open job, whose end then
leaves the head alone, so a ring that software restarts during a job is
empty at zero when the job ends and runs no stale descriptor.

Minimum full-rate pass length
-----------------------------

A B half can be reloaded only once the last row of the pass before the
previous one has left stage 7. Say the last row of pass k that uses half
``h`` issues in cycle T. Its hold timer is loaded with ``TAD_ARRAY_OUT - 1``
in that cycle, so it reaches zero in cycle T + ``TAD_ARRAY_OUT``, the cycle in
which that row leaves the array, and the loader claims the half then. The
reload of ``h`` for pass k+2 is made of these terms:

==========================================  ========================
term                                        cycles
==========================================  ========================
hold timer, from cycle T                    ``TAD_ARRAY_OUT``
request slot register                       1
B reads, one granted per cycle              ``TAD_CHANNELS``
scratchpad latency after the last grant     ``TAD_SPM_RD_LAT`` (4)
return register (check, mask and residues)  1
loaded flag                                 1
==========================================  ========================

Row 0 of pass k+2 can therefore issue in cycle
T + ``TAD_ARRAY_OUT`` + ``TAD_CHANNELS`` + 7 at the earliest. Pass k+1
issues its P rows in cycles T+1 to T+P, so pass k+2 follows it without a
gap only when P is at least ``TAD_ARRAY_OUT + TAD_CHANNELS + 6``. With the
eight-cycle stage that is 105 rows on the large build and 89 on the small.
The first reload write into the half lands several cycles after the claim,
well after the row of cycle T has read its last B word at stage 7.

The B grant is combinational, so the reads take one cycle each only when
none of them is lost. A B read loses its bank pair to an A read of the same
cycle until it has waited ``TAD_SPM_AGE_LIMIT`` (8) cycles, and it can lose
to a write-back too (see Scratchpad). Every read that is not granted in its
cycle delays the loaded flag by one cycle. How many are lost depends on
where A and B sit in the scratchpad, so a pass needs one row more for each
weight read that loses its bank pair during the reload.

A pass that waits for its half ends that much later, which gives the reload
for the pass after it the same time in hand. When every pass is short by
the same number of rows, only every other pass waits. The halves of passes
1 and 2 are free from the start, so in a job of nine passes, passes 3, 5, 7
and 9 wait, each as many cycles as the passes are rows short. Take a 3x3
DWCONV tile of 100 pixels on the large build. Its nine passes are five rows
short, so the tile stalls 4 x 5 = 20 cycles more on B than a tile of long
passes, plus at most one cycle for each lost weight read. With 104 pixels
it would stall 4 cycles more, again plus at most the lost reads.

Passes under the full-rate length are correct but stall on B (and, below
``TAD_PASS_SPACING`` rows, on the pass spacing). We accept this rather than
pay for a third weight buffer, because the layers we target have passes of
a few hundred rows (196 in ``conv_util`` and 256 in ``gemm_resident_util``).

Safety mechanisms
-----------------

Every mechanism reports into ``tad_safe``. A corrected ECC error raises
``alarm_ce``; anything uncorrectable raises ``alarm_ue`` and aborts the
running job. The one exception is a scrub report (``tad_spm_scrub_ue``),
which sets ALARM.SCRUB_UE and raises ``alarm_ue`` but aborts nothing, makes
no error log entry and counts in none of the ``tad_safe`` counter events,
because the word may not belong to the job (interface, Background
scrubbing).

The logic that watches more than one unit sits in two safety units of its
own:

- ``tad_safe`` holds the seven delayed lockstep copies with their
  comparators, the burst tracker ``tad_safe_burst`` at ``m_axi`` and the
  alarm aggregation ``tad_safe_alarm``. The aggregation sets the ALARM bits,
  asks ``tad_cmd`` to abort, fills the error log, runs the abort watchdog and
  makes the engine fatal.
- ``tad_res`` holds the residue alarm collector ``tad_res_alarm`` and the
  self-test sequencer ``tad_res_selftest``. While a self-test runs, it also
  puts the self-test's tile command and job configuration in place of those
  of ``tad_cmd`` on their way to ``tad_opf``, ``tad_array``, ``tad_ppu`` and
  the lockstep copies.

We keep the copies out of the units they compare, so a copy is never placed
inside the block of its primary, and every safety block is placed by one of
the unit layouts. The checkers beside each stage, lane and FIFO stay in the
unit they check, because they read its pipeline registers. Every net that a
copy or the burst tracker observes is a port of ``tad_safe``.

=====================================  =====================================================
mechanism                              covers
=====================================  =====================================================
SECDED (72,64) per scratchpad word     scratchpad storage
SECDED (39,32) per accumulator value   accumulator storage
address fold in both codes             RAM address decoders, bank-pair and word selects
                                       between the address registers and the decoder
accumulator generation, row parity     accumulator writes lost or sent to another row
                                       after issue
row valid check per stage              the stage valids from the skew's first register
                                       through each stage's valid pipe to its output,
                                       against the row sideband of ``tad_acc``
B half tag in the B residues           the B half select of each stage, from the skew's
                                       first register to the B buffer read of every
                                       channel
accumulator enable copy                the capture of array rows and the RAM write
                                       enable of ``tad_acc``, against the row sideband
mod-3 transport residue per word       words in flight between ECC decode and use: DMA
                                       FIFOs, A FIFO, skew registers, the A register of
                                       each stage column, B buffers and stage B
                                       registers, accumulator seed, incoming FP32 word
                                       of each float stage, PPU input, write-back data
mod-3 residue of each integer stage    the untruncated sum (products and incoming value),
                                       predicted from the operand words and the carried
                                       residue only
A word parity per stage                the A broadcast wires from each column register to
                                       the multipliers of every channel
mod-3 residue of each float product    the significand multipliers of the float stages
accumulator read-modify-write residue  the path from the accumulator read through the
                                       array to the accumulator write and the PPU input
PPU multiplier residue                 the requantization product
PPU row address parity                 the row address pipe from ``tad_ppu_pix`` to the
                                       output buffer write
command queue parity                   every field of a ``tad_opf`` queue entry, from the
                                       push to its last read
lane bus check bits                    the valid and sideband of the lane bus and the
                                       lane weight bus, from where they are made to the
                                       element lanes and the weight register
delayed lockstep                       ``tad_cmd`` and ``tad_dma_ctrl`` (their outputs and the
                                       job state of ``tad_cmd``), the A address
                                       generator, row issue control and B loader of
                                       ``tad_opf`` (``tad_opf_agen``, ``tad_opf_issue``,
                                       ``tad_opf_bload``), the tile information FIFO
                                       and pixel address counters of ``tad_ppu``
                                       (``tad_ppu_pix``), and the output buffer
                                       pointers, write-back queue and write-back row
                                       address of ``tad_ppu`` (``tad_ppu_wb``)
burst tracker at ``m_axi``             the write framing of the DMA data path (``wlast``
                                       against the burst length), and in the fatal state
                                       the completion of accepted bursts
start-up self-test                     the stage, accumulator, PPU, element lane and DMA
                                       FIFO checkers and the seven lockstep comparators, after
                                       reset and on request
duplicated job flags of ``tad_cmd``    upsets of the job open and fetch owed flags,
                                       corrected in the cycle of the upset
abort watchdog                         an abort that never ends, from the recorded
                                       failure to the job end, the wait for the last
                                       descriptor beat included (fatal state)
=====================================  =====================================================

No mechanism covers, in this release:

- a fault in ``tad_cmd`` or ``tad_dma_ctrl`` state that has not yet reached a
  compared output (the lockstep sees only outputs, the job state and the job
  flags of ``tad_cmd``);
- the DMA data path beyond the ``wlast`` check: its read beat counter and
  the scratchpad addresses it generates;
- an even number of flipped bits among the fields that one reader takes
  from a ``tad_opf`` queue entry, which the queue parity misses;
- the lane sideband inside ``tad_ppu`` after its check: the last flag,
  parameter half, end flag and row index on their way through the lane
  stages, and a sideband wrong in an even number of bits;
- a row address of ``tad_ppu`` wrong in an even number of bits between
  ``tad_ppu_pix`` and the buffer write, which its parity misses;
- an accumulator write row wrong in an even number of bits when two rows
  swap their words, and an accumulator write lost inside the RAM wrapper to
  a row that the writing pass before it did not write (see Address folding);
- an even number of flipped control bits (first, last, parameter half, end,
  generation) in one entry of the accumulator's row sideband line, which
  their parity misses;
- the data and residue fields of the output buffer, which the write-back
  copy does not hold (the write-back residue check covers them);
- the PPU shift, rounding, zero point, saturation and activation after the
  checked multiply;
- the float activation and conversion of ``tad_ppu`` (``tad_ppu_fp``),
  which has no residue check;
- inside each stage, the A input pins of the integer multipliers when the
  paired B element is a nonzero multiple of 3 (see Array and stage);
- the float element decode, exponent logic, alignment, addition,
  normalization and rounding, whose output residue is generated from the
  output word;
- the CSR block, the reset synchronizer and the alarm aggregation
  ``tad_safe_alarm`` itself;
- write beats sent while the AW of their burst is presented but not yet
  accepted, whose ``wlast`` the tracker cannot check.

Row valid, B half and accumulator enable checks
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A stage that misses the valid of a row keeps the output of the row before
in its output register, and the next stage adds its products to that stale
word. A stage whose B half select is wrong multiplies by the weights of the
other pass. In both cases every word carries its own right residue, so the
transport and stage residue checks see nothing and the job would end as a
success with a wrong output. The check must tie each word to its row and
its half. We looked at three ways: a second copy of the valid and select
lines, compared where they are used; a row or half tag folded into a
residue that is carried anyway; and a count of rows per stage compared at
the accumulator. A count would say that a row went missing, but only at the
end of a pass and not which one, and it sees no select fault. So we copy the
valid and fold the half into the B residue, and we build the copy of the
valid from registers that already exist.

The row sideband delay line of ``tad_acc`` holds the valid and lane bits of
every issued row for ``TAD_ARRAY_OUT`` cycles, from its own register
(``tad_opf_row_valid``), so it already is a second copy of the skew's valid
lines. ``tad_acc`` hands ``tad_array`` one bit per stage column
(``tad_acc_stage_due``), taken from the entry ``TAD_SEED_LAT`` + (s + 1) x L
and set for a valid row that is not a lane row. ``tad_safe_array_valid``
compares it with the output valid of every stage of every channel
(``tad_mac_out_valid``), ORs the differences of each column into a register
and joins the array's transport alarm. A valid lost or raised in the skew's
first register, in a stage's delay line, on the stage valid wires or in the
valid pipe of any stage therefore shows at the output of that stage, in
every channel the fault reached, and the job ends with TRANSPORT two cycles
later. A valid lost in the sideband line itself shows the same way at the
next stage column. We compare per channel rather than per column, because a
column check would not see a fault in one stage's own valid pipe. The
compare adds one XOR per stage and one register per column, and no copy of
any valid. Synthesis now keeps the output valid register of every stage,
which only channel 0's stage 7 had before.

A spurious valid in a stage that holds no row is harmless to the data. Its
pipeline registers take values they already hold, except the s1 registers,
which take whatever is on their inputs, and the result reaches the stage's
output register in a cycle that the next stage does not sample. It is
flagged all the same.

The B buffers write the residue of each word of half 1 advanced by one (0
to 1, 1 to 2, 2 to 0) and that of half 0 unchanged (``tad_res_bhalf``).
``tad_opf_skew`` keeps a second copy of the select line
(``tad_safe_skew``, one line of ``TAD_SEED_LAT`` + 7 x L registers tapped
at each stage), and the read path of each stage and channel takes the tag
off with the copy's bit of that stage. A stage that reads the other half
than its row names gets a residue one off its word and fails its own B
transport check in every channel the wrong select reached. For example, a
stage that should read half 0 but reads a half 1 word of residue 2 receives
the residue 0 and flags TRANSPORT. The tag costs two bits of logic per stage
and channel, and no register beyond the copy line.

``tad_safe_acc`` builds the capture enable (a valid array row at the entry
``TAD_ARRAY_OUT``) and the RAM write enable (that row when it is not in a
last pass, or a lane row not in a last pass at the entry
``TAD_ELEM_WR_LAT``) from the same sideband line and compares them with
``tad_acc_cap_valid_s68`` and ``tad_acc_wr_en_s69``. A capture lost because
``tad_array_valid`` dropped, and a write lost or added in any pass, raise
TRANSPORT one cycle after the register they upset. Without it a lost write
was caught only where the writing pass before had written the same row (see
Pass generation), and a last-pass row that missed its capture would have
left ``tad_ppu`` a row short.

``tad_safe_acc`` also runs a parity of the first, last, parameter half, end
and generation bits of each row beside the sideband line, from the issue
cycle, and checks it where those bits are used: at entry 2 for the read
side (seed select, bias half, expected generation), at the entry
``TAD_ARRAY_OUT`` and in the capture registers for the write and
``tad_ppu`` side. Only entries that hold an issued row are checked. A flip
of one of these bits anywhere along the line or in the capture registers
then raises TRANSPORT in the cycle after the register that uses it, so a
middle-pass row sent to ``tad_ppu``, a row seeded with the bias or a row
requantized with the other parameter half ends the job. The start-up fill has its own
copy of its row counter in ``tad_safe_acc``, which gives the fill writes
their row parity and the enable copy its fill writes.

These checks miss:

- an even number of flipped control bits in one sideband entry or in the
  capture registers;
- a fault inside the B buffer read that moves the word select of some bits
  but not the residue select, when the difference of the two words is a
  multiple of 3;
- a valid lost at the issue together with its sideband, because both
  copies start there. The issue control is checked by its lockstep.

None of these checks is part of the start-up self-test. They report
into the transport alarm, which has no invert input in the array and the
accumulator.

Delayed lockstep
~~~~~~~~~~~~~~~~

``tad_safe_lock_cmd``, ``tad_safe_lock_dma``, ``tad_safe_lock_agen``,
``tad_safe_lock_issue``, ``tad_safe_lock_bload``, ``tad_safe_lock_pix`` and
``tad_safe_lock_wb`` each hold a second copy of their unit (``tad_cmd``,
``tad_dma_ctrl``, the A address generator ``tad_opf_agen``, the row issue
control ``tad_opf_issue``, the B and parameter loader ``tad_opf_bload``, the
tile information FIFO and pixel address counters ``tad_ppu_pix``, and the
output buffer and write-back queue ``tad_ppu_wb``) that runs two cycles
behind the primary. The copy gets every input of the primary through two registers and
its reset through its own two-flop release, so in every cycle it holds the
state the primary held two cycles before and sees the inputs the primary saw
then. Nothing of the copy is used except by its comparator, and nothing of
the primary is copied into it. We put the DMA wrapper's control and data path
signals on ports of ``tad_dma`` so that the copy of ``tad_dma_ctrl`` gets the
same data path inputs as the primary, and ``tad_opf`` brings out the inputs
and outputs of ``tad_opf_agen``, ``tad_opf_issue`` and ``tad_opf_bload`` in
the same way. These three copies take the command at their own pointer of
the ``tad_opf`` queue (A, head and B), so an upset of the queue storage
itself reaches both sides alike and is left to the queue parity.

The issue control and the B loader drive each other (the issue fire, pass
and command ends against the loaded flags of each half), and each copy takes
these signals from the other primary, so a fault in one of them shows on
its own comparator. We build the copy of ``tad_opf_bload`` with the read data
and residues tied to zero. Its control never looks at the data, and the
words it loads carry their own residues, so only the B and parameter read
addresses, requests, half selects, loaded flags, channel and tap indices and
the lane weight-bus control are compared, never the words or the transport
alarm. The copy of ``tad_opf_issue`` is compared on the row sideband, the
issue fire, pass and command ends, the output tile information, its stall
events and its busy flag. The stage valids and B half selects that the skew
registers carry from the fire to the array, and the lane bus built from the
row sideband, are outside the copy.

``tad_ppu`` brings out the buffer write of its last stage (valid, entry
count, mask, row address and tile end) and the buffer's empty flag for the
copy of ``tad_ppu_wb``. We build the copy with one-bit data and residue
fields tied to zero (parameters ``ROW_DATA_BITS`` and ``ROW_RES_BITS``),
because the write-back data carries its own residue and a full copy would
double the buffer's register-file macros. The copy's buffer then holds the
row address, mask and tile end of each entry in flops. The row address is computed
by the pixel counters before the buffer, so both copies of ``tad_ppu_wb`` get
the same address, and a fault in those counters is left to the copy of
``tad_ppu_pix``.

``tad_ppu_pix`` holds the tile information FIFO and the pixel, line and
column counters that give each finished row its scratchpad address.
``tad_ppu`` brings out its inputs (the row take and tile end) and its outputs
(the current pixel address, the head entry's tile end, valid channel count
and fill flag, and the FIFO ready and empty flags), and the tile information
push comes from the ``tad_opf`` outputs. The ready and empty flags are
compared in every cycle and the rest only with a row take, because the FIFO
storage is not reset. A flipped counter bit therefore shows at the next row
taken inside a tile, before that row's write reaches the buffer
(``addr_fault_pix``).

The comparator takes every output of the primary, plus the job state of
``tad_cmd`` (``tad_cmd_job_state``), its fetch owed flag and its abort
pending flag, which we compare so that an upset of the job sequencer is seen
within cycles rather than at the job end. A payload is
compared only while its valid is high (a tile command with
``tad_cmd_tile_valid``, an AW with ``awvalid``, a read beat's scratchpad
address only on a data beat taken from ``m_axi``, a DMA error record's
response and address only while it is held), because payload registers
and FIFO storage are not reset and the two copies start from different
values there. Every valid, ready, done and status output is compared in every
cycle. The row index of ``tad_opf_issue`` is compared in every cycle as
well, because it follows the reset row counter even between rows, while its
pass select comes from the queue and is compared only with a row.

Both sides are XOR-folded to 32 bits (fold bit i is the parity of output bits
i, i + 32, i + 64, and so on), so any single differing bit changes exactly one
fold bit and is caught. Two differing bits that are a multiple of 32 apart in
the same cycle cancel. The primary fold is registered twice to line up with
the copy fold, and the XOR of the two is OR-reduced into one mismatch flop.
The flip input ``tad_res_st_lock_flip`` inverts fold bit 0 on the copy side
while it is high, so the self-test can see each comparator fire (bit 0 of the
top-level wire for ``tad_cmd``, bit 1 for ``tad_dma_ctrl``, bit 2 for
``tad_opf_agen``, bit 3 for ``tad_ppu_wb``, bit 4 for ``tad_opf_issue``,
bit 5 for ``tad_opf_bload`` and bit 6 for ``tad_ppu_pix``).

The copy is released from reset two cycles after the primary, and the
mismatch flop is held at zero by the copy's reset, so the comparator is quiet
until the copy has run its first cycle. The input delay registers and the two
primary fold registers have no reset. They are loaded on the two clock edges
after the primary's release, while the copy is still in reset, so the copy and
the mismatch flop see the same values as they would with reset registers.
Taking the compare into one flop does not change coverage either, because
the flop holds in cycle t + 3 exactly the inequality of the two 32-bit folds
that was compared in that cycle before. A divergence on an output of
the primary in cycle t gives a mismatch in cycle t + 3 and the abort request
and ``alarm_ue`` in cycle t + 4, well inside ``TAD_JOB_END_HOLD``.

The engine becomes fatal on a mismatch whose compared outputs the primary
produced while it was aborting (``tad_safe`` matches each mismatch with
``tad_cmd_aborting`` of three cycles before). A divergence that the abort
itself clears, for example a job state upset while the job runs, only aborts
the job. The pair cannot be brought back into step except by a reset, so if a
fault leaves state that the abort does not clear (the primary has already
reported the job, say), the comparator keeps firing, the next job is aborted
and the engine becomes fatal.

An upset of the ``tad_cmd`` job state must not take effect before the abort
request that it causes, four cycles later. Otherwise the primary could report
the job, fetch the next descriptor or start its own drain while the copy
still runs the job, and a drain that the copy does not share makes the
engine fatal. ``tad_cmd_fetch`` therefore keeps three flags beside the state:
a job is open (from the fetch request to the job report), a descriptor fetch
is owed, and the end state was entered from a full hold or a finished drain.
A state that disagrees with them stops issue and waits for the abort
request, which then moves it to the abort state:

- the idle state with a job open starts no fetch;
- a fetch state with no request on offer and no beat owed waits;
- the abort state with no cause recorded, or with descriptor beats still
  owed, neither drains nor raises ``tad_cmd_aborting``, so the primary starts
  the flush and DMA abort in the same cycle as the copy (an abort during a
  fetch waits for the last beat). In the fatal state it drains without the
  beats;
- the end state entered any other way reports nothing.

With no job open, the primary goes back to idle in the cycle after any other
state, which puts it in step with the copy again. The lockstep then raises
its alarm and logs it against the ring head, and no job ends.

The hold counter is reloaded in every other state, so a hold entered by an
upset lasts the full ``TAD_JOB_END_HOLD`` cycles. Descriptor beats are
written whenever a fetch is owed, and failure events are taken in every state
of an open job, the abort included. With these rules a single upset of the
job state is meant never to end a job as a success and never to start a
fetch while a job is open.

The top-level tests upset each of the three bits in these states, and each
upset only aborts the job with LOCKSTEP (or, with no job open, only raises
the alarm):

=====================================  =========================================
state at the upset                     test
=====================================  =========================================
no job open                            ``idle_state_upset``
fetch with beats owed, and check       ``fetch_state_upset``
run                                    ``lockstep_state_sweep``
run and hold at the job end            ``end_hold_lockstep`` (bit 0),
                                       ``end_hold_state_bit1``,
                                       ``end_hold_state_bit2``
descriptor request and descriptor AR   ``desc_req_state_upset``
abort drain, at its start and later    ``drain_state_upset``
job report and the cycle after         ``report_state_upset``
=====================================  =========================================

An upset in the cycle of the descriptor request or its AR aborts the job
with LOCKSTEP, and RESUME then runs it in full. During the drain the upset
restarts the primary's drain count. The job keeps the cause of its abort
and only the LOCKSTEP alarm rises, but if the units are already idle, the
two copies end the abort in different cycles and the engine becomes fatal
with STATUS.DRAINED set. An upset at the report leaves the job reported
good with the right output and logs LOCKSTEP against the next head.

The job open and fetch owed flags guard the state, so an upset of one of
them must be neither trusted nor left to the lockstep, which would see it
only three cycles later. A flag that is cleared under an open job would let
the primary request the head descriptor again within two cycles, and a fetch
owed set during a drain would stop the drain for beats that never come. We
therefore keep each flag in two flops: the flag in ``tad_cmd_fetch`` and its
duplicate in ``tad_safe_cmd_flags``, which both load the same next value.
``tad_safe_cmd_flags`` compares the two in every cycle. When they differ,
one of them was upset in this cycle, and the job state, which a single upset
cannot have hit as well, gives the right value: a job is open in every state
but idle, and a fetch is owed exactly in the fetch data state. The
controller acts on that voted value in the same cycle and both flops take
the next value formed from it, so a flag upset changes nothing that the
primary does and the pair is in step again in the next cycle. The
disagreement (``tad_cmd_flag_err``) goes to ``tad_safe`` as a lockstep event
of its own, so the alarm, the log entry, one cycle in the LOCKSTEP counter
and the abort request come as for a comparator mismatch, three cycles
sooner. It never makes the engine fatal, because the primary and the copy
stay in step. The copy of ``tad_cmd`` has its own flag pairs, and the voted
flags reach the comparator as ``tad_cmd_busy`` (job open) and
``tad_cmd_fetch_owed``, beside ``tad_cmd_abort_pending``. A fault in the
next-value logic that both flops share is therefore seen as a mismatch of
compared outputs.

With the vote, the abort request that follows a flag upset finds known
state. The job that is open then ends with LOCKSTEP (or keeps its earlier
cause, such as ABORT in a drain) and the engine stays out of the fatal
state. An upset in the cycle of a job report, or with no job open, raises
the alarm against the ring head and ends no job. In the tests
``desc_req_job_open_upset``, ``desc_req_fetch_owed_upset``,
``drain_job_open_upset``, ``drain_fetch_owed_upset``,
``report_job_open_upset`` and ``report_fetch_owed_upset`` each upset gives
exactly this outcome.

The flag pairs miss two upsets in one cycle that hit a flag and its
duplicate, or a flag and the job state, and a stuck duplicate raises an
alarm in every cycle in which the flag changes. The end ready flag has no
duplicate, because the rules above already cover it: an end state without
it reports nothing and waits for the lockstep abort
(``desc_req_end_ready_upset``, ``drain_end_ready_upset`` and
``report_end_ready_upset``). The self-test does not reach the flag compare,
because its lockstep step flips only the comparator folds.

The descriptor check holds its results for the whole job: the addresses,
strides, shapes, kernel, run, mode and job flags, the staging regions and
the products and constants derived from them (about 890 bits in
``tad_cmd_check``). The tile walkers, LOAD, STORE and the job configuration
read them as constants, and the lockstep compare of ``tad_cmd`` does not
see an upset of them. In a single-upset campaign, one flipped bit of the C
line stride moved the stores of a BF16 GEMM to unaligned addresses and the
job still ended as a success.

``tad_safe_chk_hold`` guards these registers with parity. The fields are
packed into eight groups of at most 128 bits, and in the cycle in which the
check reports done, the eight group parities are stored. From then on the
parities are recomputed in every cycle into a register, and the compare
with the stored bits runs one cycle later, which keeps the 128-input XOR
trees and the compare in separate cycles. Combinational results of the check
(the steps, slot sizes and byte counts formed from held registers) are
covered through their sources. While the job is in its run state, a
mismatch (``tad_cmd_hold_err``) goes to ``tad_safe`` as a lockstep event in
the same way as a flag pair disagreement. The alarm, the log entry and the
abort request therefore follow two cycles after the upset, the job ends with
LOCKSTEP and the engine stays out of the fatal state. The compare reports a
mismatch once and waits for the next check to rearm it. An upset with no job
running is harmless, because the next check writes every field again before
its job starts. The test ``check_c_line_upset`` flips bit 3 of
``u_cmd.u_check.tad_cmd_chk_c_line`` during a BF16 GEMM, expects the job to
end with LOCKSTEP and then runs the same job in full after a reset.

The parity misses an even number of flipped bits in one group, and upsets
during the check itself, between the cycle in which a field is written and
the cycle of done. The parity is formed from the registers as written, so a
fault in the logic that computes a value, or a bit stuck at the value it
should take, goes unseen. The check's internal registers that only decide
its cause (the region ends, the fit sums and the unused products) are not
covered. The self-test does not exercise the parity compare.

A verification test can upset these registers (paths from the top level):

======================================================  ==================================
register                                                use
======================================================  ==================================
``u_cmd.u_fetch.job_state``                             ``tad_cmd`` job state (3 bits)
``u_cmd.u_check.tad_cmd_chk_c_line``                    C line stride held by the
                                                        descriptor check
``u_dma.u_ctrl.tad_dma_ctrl_rd_done_q``                 ``tad_dma_ctrl`` read completion
``u_dma.u_ctrl.tad_dma_ctrl_wr_beats_ready``            ``tad_dma_ctrl`` granted write
                                                        beat count
``u_dma.u_data.tad_dma_data_w_beat``                    the W beat counter of the data
                                                        path, checked by the burst tracker
``u_opf.u_agen.tad_opf_spma_addr``                      A row address requested from
                                                        the scratchpad
``u_opf.u_issue.tad_opf_row_idx``                       accumulator row of the issued
                                                        row
``u_ppu.u_pix.tad_ppu_pix_addr``                        PPU pixel byte address of the
                                                        next row inside a tile
======================================================  ==================================

The pixel address counter is used only by rows that a tile takes after its
first, which loads it from the tile entry. In ``addr_fault_pix`` a 64-cycle
force of bit 5 (the lowest scratchpad row bit) from the start of a tile's
last pass ends the job with LOCKSTEP, leaves the engine out of the fatal
state, and the job then passes after a reset. A one-cycle upset of the
same bit after 230 issued rows raised no alarm and the job's output was
correct. The counter still held the previous tile's last address then, so
we take it that the next tile reloaded it before any row used it.

A fault on the write-back row address is best placed on the net
``tad_ppu_wb_addr`` under ``tad_top``, which carries the address from
``tad_ppu`` to the scratchpad and to the comparator. A wrong address there
during a write-back request is a mismatch with the copy. A force that is
still held while the abort drains, with write-back requests still up, is a
mismatch during the abort, so the engine becomes fatal as for any other
pair. With the site on this net, ``addr_fault_wb`` (a 64-cycle force) ends
the job with LOCKSTEP and then finds the engine fatal, so its retry fails.
A force held on the buffer read pointer
(``u_ppu.u_wb.tad_ppu_wb_rd_ptr``) gave the same result in that test.

Note that the outcome of an upset depends on whether the abort clears it.
Setting ``tad_dma_ctrl_rd_failed`` for one cycle, for example, stops the
primary's read issue while the copy issues a further read, so the copy then
waits for a response that never comes, the pair stays out of step and the
engine becomes fatal during the abort. The registers in the table are
cleared by the abort (the job state, the completion pulse) or checked
elsewhere (the W beat counter), except ``tad_opf_spma_addr``, whose upset
can also leave the A address generator out of step with its copy. The row
index takes the row counter again in the next cycle, so after its upset the
pair is back in step at once. In ``addr_fault_issue`` a one-cycle upset of
bit 0 in mid-job ends the job with LOCKSTEP, and the same job then runs
again without a reset and passes. With the issue comparator removed from a
copy of the design, the same upset ended that job as a success with wrong
output rows. The B row address is best flipped on the net
``tad_opf_spmb_addr`` under ``tad_top``, like the write-back address. In
``addr_fault_b`` a one-cycle flip of bit 0 on a B request in mid-job ends
the job with LOCKSTEP, and the same job then runs again without a reset and
passes. Without the B loader comparator the same flip ended that job as a
success with no alarm.

Burst tracker
~~~~~~~~~~~~~

``tad_safe_burst`` sits between ``tad_dma`` and ``m_axi`` and keeps its own
counts from the handshakes at the port: the lengths of accepted write bursts
whose data is not complete (a FIFO of ``TAD_AXI_WR_OUTST`` entries), the
write beats sent and not yet matched to a burst, the write responses owed and
the read bursts owed. Write beats are matched to bursts by count, never by the
DMA's ``wlast``, so beats that run ahead of their AW handshake are counted
correctly. The port's ``wready`` comes late in the cycle, so the next beat
count and whether the head burst closes are worked out for both outcomes of
the handshake, and ``wready`` only selects one.

In normal operation the tracker is transparent except in three ways. It
drives ``wlast`` from its own count once the burst's AW has been accepted,
and flags a DMA ``wlast`` that disagrees as a lockstep mismatch. It lets a
write beat out only into a burst whose address is accepted or on the bus, so
the surplus beats of a DMA that lost count wait inside the engine instead of
at the port. And it refuses an address it could not count, which the DMA's
own limits never reach. The DMA's idle, as ``tad_cmd`` sees it, also waits for
the tracker to see nothing in flight, so an abort does not end while the bus
is still busy.

In the fatal state the tracker blocks every new address (an address already
on the bus is let through and counted, to keep AXI's valid rule), sends the
missing beats of every accepted burst with zero strobes and its own ``wlast``,
and holds ``bready`` and ``rready`` high. A DMA write beat already on the bus
keeps the channel until it is taken. Once nothing is owed it sets
``STATUS.DRAINED``. If its counts ever stop describing the bus (a response
with none owed, or a beat count overflow) it never sets DRAINED.

The DMA takes no part in this drain. ``tad_dma`` and the lockstep copy of its
control see ``tad_cmd_dma_abort`` or ``tad_safe_fatal`` as their abort, so
the abort stays on through the fatal state although the job has ended. The
control keeps its queues flushed and drops every R beat, which therefore
never reaches the scratchpad. The data path drops the W beats and burst
lengths still queued and offers no further W beat. A beat that was on the
bus at the fatal entry keeps W until its handshake. A beat in the output
register that was not on the bus at the fatal entry never will be, so the
tracker tells the data path (``tad_safe_w_own``, high while the tracker
drives W itself) and the data path drops it in the next cycle, without a
handshake and without a count in DMA_WR_BYTES. The data path is thus empty
within a few cycles of the fatal state, so a self-test can run at any point
of the drain, and once the tracker has nothing owed the DMA is idle. The
test ``fatal_w_stage_idle`` makes the engine fatal while the write beats of
an aborted COPY stream. The bus drained about 60 cycles after the fatal
entry there, and STATUS.IDLE rose 7 cycles later, when the discard window
of ``tad_ppu`` closed.

For example, an upset that makes the DMA data path end a 32-beat burst after
16 beats leaves the memory waiting. The tracker flags the missing ``wlast``,
the job is aborted, and since the DMA cannot finish the burst the abort runs
into the watchdog or a further mismatch, the engine becomes fatal, and the
tracker sends the 16 missing beats with zero strobes. When the upset makes the
DMA send surplus beats instead, the tracker closes the burst at its length and
holds the surplus back, so nothing is left to complete.

Command queue parity
~~~~~~~~~~~~~~~~~~~~

A tile command waits in the ``tad_opf`` queue while the A address
generator, the B loader and the issue control each walk it at their own
pointer, and each of them reads its fields for as long as its pointer holds
the entry. ``tad_safe_cmdq`` keeps three parity bits per entry, one over
the fields of each reader, written at the push from the command as
``tad_cmd`` hands it over:

=====================  ==========================================================
reader                 fields under its parity bit
=====================  ==========================================================
A address generator    A base and strides, band row, input size, ``oh0``,
                       ``out_w``, pixels, kernel width, strides, dilations,
                       padding, chunks, pass count, first tap and chunk,
                       ``a_release`` (235 bits)
B loader               B base and channel stride, parameter address,
                       ``load_params``, pass count, chunks, first chunk,
                       input channels, ``b_release`` (118 bits)
issue control          pixels, pass count, ``first_run``, ``last_run``, C base
                       and strides, ``out_w``, ``nvalid``, ``c_done``,
                       ``lane_base`` (104 bits on the small build, 105 on the
                       large)
=====================  ==========================================================

In every cycle in which a pointer holds an entry, the parity of the fields
read at that pointer is compared with the entry's bit for that reader. A
field that two readers take (the pass count, for example) is under both
bits. The parameter half select is written by the B loader after the push,
so it keeps a copy of its own, written with it and compared at the head.
The select bits and their copies are reset, because the head reads the
select before the B loader has written it for a command that loads
parameters. A mismatch is registered and raises ``tad_opf_alm_transport``,
so the job ends with TRANSPORT.

A field upset therefore shows at the next cycle in which a pointer that
reads it holds the entry, before or while the field is used. In
``cmdq_c_base_fault`` bit 5 of the C base of entry 1 is upset one cycle
after the push, while the head still issues the tile before it. The check
fires in the first cycle in which the head holds entry 1, and the job ends
with an uncorrectable alarm instead of a success. An upset of a field after its
last reader has moved on is not seen and does no harm.

We chose parity over a copy of the queue in the lockstep units because one
bit per reader covers every single upset of an entry with six parity trees
(three at the push and one at each pointer) and nine flops, where a copy
would hold every bit of every entry a second time.
The parity misses an even number of flipped bits among one reader's fields.
``tad_opf`` has no self-test invert input, so the queue parity is not part
of the self-test.

Lane bus checks
~~~~~~~~~~~~~~~

The lane bus and the lane weight bus each carry two check bits beside their
sideband, a copy of the valid and a parity bit.
``tad_safe_lane_gen`` in ``tad_opf`` forms them, and the checks sit where
the sideband is used: ``tad_safe_lane_chk`` in ``tad_ppu`` for the lane bus
and ``tad_res_weight`` for the weight bus.

The parity of the lane bus covers the first and last flags, the row index,
the parameter half, the end flag, the weight half select and the byte
offset (``lane_base``). Its weight half and byte offset part is taken at the
issue fire, from the same values that ``tad_opf_lane`` registers, and the
rest from the row sideband of the issue cycle. The valid copy and the
parity then go through delay registers of their own to ``t + TAD_SEED_LAT``.
``tad_safe_lane_chk`` compares the valid with its copy in every cycle, and
on a lane row the parity of the sideband that the lanes take in that cycle.
A flipped byte offset or weight half therefore shows wherever it lands,
in the delay registers of ``tad_opf_lane`` or on the wires to the lanes. The
result is registered twice to sit beside the row word checks and raises
``tad_ppu_alm_lane_transport``. The weight half select flipped for one
depthwise row (``dwconv_lane_bus_fault``) and bit 3 of the byte offset
flipped for one element-wise row (``eltwise_lane_bus_fault``) are both
caught here, and the job ends with an uncorrectable alarm.

The weight bus fields leave the output registers of the B loader, which its
lockstep copy compares, so ``tad_safe_lane_gen`` forms their parity (half,
channel and byte) from those registers. ``tad_res_weight`` registers the
check bits beside the load register of ``tad_ppu_weight`` and checks the
valid in every cycle and the parity on every word. The valid copy comes
from the B loader's valid register itself, so an upset of that register is
left to the lockstep copy.

Both checks take ``tad_res_st_invert`` and then expect the inverted parity,
so they fail on every lane row and every weight word of the lane steps of
the self-test. The self-test pulse of the row word check
(``TAD_ST_ELEM_WORD``) needs the lane bus check to fire in the same cycle,
and that of the weight word check (``TAD_ST_ELEM_WEIGHT_WORD``) needs the
weight bus check, so a blind sideband check leaves ELEM clear. The valid
compares are not inverted and are not part of the self-test. The lane
sideband is not checked again after ``tad_ppu`` has taken it, so the last
flag, parameter half, end flag and row index are unchecked on their way
through the lane stages.

Start-up self-test
------------------

``tad_res_selftest`` proves, before the first job, that the residue and
DMA transport checkers and the lockstep comparators can still fire. It drives a short sequence through the datapath
with the prediction of each checker under test inverted, and expects every
one of them to raise its alarm. It runs once after reset, starting in the
cycle after ``tad_spm_filled`` rises, and again when software writes
``CTRL.SELFTEST`` while no job is fetched, running or aborting.

A run that software requests begins with a fixed wait of ``TAD_ST_CLEAR``
cycles (80) in the clear state, before its first push. We need it after a
fatal entry, which ends the running job without waiting for ``tad_opf``,
``tad_ppu`` and the DMA (see Command processor). Rows that the job issued
before its abort then still run through the array, the accumulator and the
element lanes, up to ``TAD_ARRAY_OUT`` + 2 cycles after their issue, and
``tad_ppu`` discards what reaches it for ``TAD_PASS_SPACING`` cycles from
the rise of the flush. Both begin before the job ends and so before any self-test can
start, and the wait of ``TAD_PASS_SPACING + TAD_ST_SETTLE + 1`` cycles
outlasts them, with about a dozen cycles to spare after the earliest
start. In ``selftest_fatal_lockstep``, with the self-test written 8 cycles
after the fatal entry, ``tad_opf`` and ``tad_ppu`` went idle 21 cycles
before the wait ended. Because the wait is counted from the start and not
from the fatal entry, the length of the run does not depend on when it was
requested, and a run in the halted or the idle state simply waits on an
empty datapath. The start-up run follows the zero-fill with nothing in
flight and skips the wait.

During the wait ``tad_res_st_busy`` is already high, so jobs are held off
and the scrub pauses, but ``tad_res_st_run`` is low. The checkers are not
inverted, the fired bits and pulse counts do not move, ``tad_res`` passes
the configuration and tile fields of ``tad_cmd`` on unchanged, so the rows
in flight finish in their own format, and ``tad_res_alarm`` reports their
alarms as usual. The checker of the sequencer asserts that ``tad_opf`` and
``tad_ppu`` are idle whenever the invert rises.

Each checker under test has an invert input (``tad_res_st_invert``,
``tad_res_st_inv_fp`` for the float product checks and
``tad_res_st_dma_step`` for the two DMA checks). With it high, the checker compares the residue of the datapath with its own
prediction advanced by one (0 to 1, 1 to 2, 2 to 0), so a correct datapath
and a working comparator give a mismatch on every valid word, whatever the
data. Only the copy of the prediction that goes into the compare is
advanced. The carried residues that travel on to the next stage, the
accumulator and the post-processor stay right, so the inversion of one
checker never leaks into another.

The sequencer pushes one tile command of its own into ``tad_opf``, through
the same queue as the commands of ``tad_cmd``, with the configuration of
``tad_cmd`` replaced by INT8 signed operands and INT8 output. The command is
one output pixel with a 1x1 kernel and 64 input channels, so it runs two
passes of one row each, loads its parameters, and is both the first and the
last run:

- pass 0 is seeded with the bias, goes through all eight stages of every
  channel and is written to accumulator row 0;
- pass 1 reads row 0 back as its seed, goes through the array again and is
  sent to ``tad_ppu``, which requantizes it and writes it back.

So one command reaches the stage residue check of every stage, the
accumulator read-modify-write check (on both passes, the second one through
the RAM) and the PPU multiplier check. Once ``tad_opf`` and ``tad_ppu`` are
idle again and eight more cycles have passed for the last alarm, the same
command runs a second time with E4M3 operands and output and with
``tad_res_st_inv_fp`` high, which reaches the float significand product
check of every stage.

Two lane steps follow, each after the same wait for idle and eight cycles.
The sequencer switches ``cfg_mode`` to 1 and pushes a one-pass DWCONV
command of one pixel and one chunk, with ``lane_base`` 0. It loads its
parameters, and ``tad_opf`` reads one weight row per channel from the B
area with a stride of 32 and sends byte 0 of each on the lane weight bus, so
every lane forms ``bias + w x a`` and hands it to the requantizer. It then
switches ``cfg_mode`` to 2 and pushes an element-wise pair: an A command
that is a first run and not a last run, which stores ``a`` to accumulator
row 0, and a B command that is a last run and not a first run, which reads
its operand from the second chunk of the A area and takes the maximum with
row 0. Three more steps push a lone B command each, which reads row 0 again
with the subtract, the minimum and the multiply. A last pass writes nothing,
so the accumulator generation does not move and row 0 stays valid for all
four B commands. For the lane steps the element-wise constants are replaced
by scales of 1, zero points of 0 and a shift of 0, and the operation comes
from the sequencer.

In the lane steps the transport checks of the lanes are inverted as well:
the row word, the selected byte, the stored weight byte, the weight word as
it is written, the seed and the parity checks of the lane bus and the
weight bus. So the depthwise row drives every lane check
but the difference check, the A row drives the row word, byte, product and
result checks (its pass ignores the seed), and the B rows add the seed, the
difference check of the maximum and of the minimum, and the result check on
each of their four operations.

The operands come from a fixed
region, the top 4 KiB of the scratchpad, which the zero-fill has just
cleared, and the output row goes back into the same region:

=========================  ===============================  =============
data                       scratchpad byte address          size
=========================  ===============================  =============
A, chunks 0 and 1          ``TAD_SPM_BYTES - 4096``          64 bytes
element-wise B operand     ``TAD_SPM_BYTES - 4096 + 32``     32 bytes (chunk 1 of A)
output row                 ``TAD_SPM_BYTES - 4096 + 64``     32 bytes
B, 64 bytes per channel    ``TAD_SPM_BYTES - 4096 + 1024``   64 x channels
depthwise weight rows      ``TAD_SPM_BYTES - 4096 + 1024``   32 x channels (inside B)
parameters                 ``TAD_SPM_BYTES - 4096 + 3072``   8 x channels
=========================  ===============================  =============

The values do not matter to the checks, so a self-test started by software
runs on whatever the region holds, and overwrites its output row. Its
commands carry no release and no ``c_done``, so ``tad_cmd`` sees none of
its pulses.

Each checker has a sticky fired bit, and the self-test passes when every
bit of a reached checker is set. A bit must prove every copy of its
checker, not just one, so the units give the sequencer an AND over their
copies next to the usual OR:

- ``tad_array`` pulses ``tad_array_st_column`` in a cycle where every
  channel of one stage column fired. Only one self-test row is in the array
  at a time, so the sequencer counts these pulses and sets ARRAY_INT at 16,
  eight columns on each of the two passes of the integer tile, and ARRAY_FP
  at 16 pulses of the float tile. The integer compare only acts on integer
  rows, and ``tad_res_st_inv_fp`` is low during the integer tile, so each
  count can only come from its own checker.
- ``tad_acc`` and ``tad_ppu`` pulse ``tad_acc_st_all`` and
  ``tad_ppu_st_all`` when every channel fired in the same cycle.
- ``tad_res_elem_alarm`` pulses one bit of ``tad_ppu_st_elem`` for each
  lane check (row word, byte, stored weight, weight word, seed, product,
  difference and result) when every lane fired it on the same row, and the
  weight word bit whenever that check fires. The row word bit also needs
  the lane bus parity check, and the weight word bit the weight bus parity
  check, in the same cycle. The lane steps run one after
  another with the lanes idle in between, so every pulse belongs to the
  step that is running. The sequencer keeps a seen flag per check, and for
  the difference and result checks per step: the difference on the maximum and
  the minimum, the result on the add, on both rows of the pair, and on the
  subtract, minimum and multiply. ELEM is set when all of them are.

After the element-wise pair has settled in the same way, the sequencer pulses
``tad_res_st_dma_go`` and
holds ``tad_res_st_dma_step`` for the DMA step. ``tad_dma_data`` then takes
a zero beat into the R FIFO in place of an R beat, through the same residue
generator, and keeps ``rready`` low in that cycle so that no R beat is lost
to it. It writes the beat to the first 16 bytes of the output row through
the scratchpad DMA port, whose write check is inverted. It also reads that
beat back into the W FIFO with a request of its own, and drops it at the
head with the W check inverted, instead of sending it on W. The W FIFO
drop of an abort or of the fatal state leaves the beat alone during the
step. Neither transfer appears on ``m_axi`` or in the done and grant pulses that
``tad_dma_ctrl`` counts. ``tad_spm_st_dma_all`` and ``tad_dma_st_w_all``
pulse when all four words of the beat failed their check.

Once both DMA bits are set, or the 2,048-cycle limit of the whole self-test
is reached, the sequencer holds ``tad_res_st_dma_step`` for nine more cycles
(``TAD_ST_SETTLE`` + 1) and then moves on to the lockstep step. We need this
settle only when the limit cuts the DMA step short. The settle after the
last lane step does not look at the limit, so the DMA step can start with
the limit already reached, and its beat reaches the head of the W FIFO nine
cycles after ``tad_res_st_dma_go``. Only ``tad_res_st_dma_step`` drops it
there, and a beat left behind would go out ahead of the next job's write
data.

The lockstep step raises all seven bits of
``tad_res_st_lock_flip`` for one cycle, which inverts fold bit 0 on the copy
side of each comparator, so every working comparator shows a mismatch in
the next cycle. No job runs during the self-test, so the folds agree
otherwise. The step holds ``tad_res_st_lock_step`` for the flip cycle and
nine more, and the sequencer takes each comparator's mismatch seen in that
window as its fired bit. There are only two fired bits for seven
comparators, so LOCK_CMD is set only when the ``tad_cmd``, the
``tad_opf_agen``, the ``tad_opf_issue``, the ``tad_opf_bload``, the
``tad_ppu_pix`` and the ``tad_ppu_wb`` comparators all fired, and LOCK_DMA
comes from the ``tad_dma_ctrl`` comparator.

The sequence then ends. It sets STATUS.STDONE and STPASS, and on a failure
raises ``alarm_ue`` through ALARM.SELFTEST. A self-test that times out in
the tile step leaves the datapath in an unknown state until reset.

Apart from the two DMA FIFO checks and the checks of the element lanes, the
transport checks are not part of the self-test. Nor is the comparison of
the maximum's select with the sign of the difference on its own, which
shares the difference flop with the residue compare and is seen only
through it.

While the checkers are inverted, ``tad_res_alarm`` keeps the residue
alarms of the array, the accumulator and the post-processor and the
transport alarms of the element lanes away from ``tad_safe`` and the
counters, so they never show as real events, and during the DMA step it
does the same with the transport alarms of the DMA and the scratchpad.
During the lockstep step ``tad_safe`` drops every lockstep and tracker
mismatch, so the provoked ones set no alarm, count in no counter, abort
nothing, are not logged and cannot make the engine fatal.
``tad_csr`` does not count the self-test rows. ``tad_cmd`` sees the
scratchpad as not yet filled until the self-test ends, so a doorbell rung
during it waits, as it does during the zero-fill. A real ECC event, or a
transport event outside the DMA step, still reaches ``tad_safe`` as usual,
except a transport event of the element lanes, which is held back from the
end of the wait to the end of the self-test. Those checks are inverted
during the lane steps, so a real error there cannot be told from the
provoked ones, and none of them is reported.

A testbench can blind one copy of a checker by forcing its mismatch flop or
wire low for the whole sequence, which must then fail with only that fired
bit clear. The product check of an element lane is best blinded on the net
``tad_ppu_elem_prod_bad_q_s5`` of ``tad_ppu_elem``, which carries the flop
of ``tad_res_elem`` out to the lane. In the same way the multiplier check of
a requantizer lane is blinded on ``tad_ppu_lane_mul_bad_q_s4`` of
``tad_ppu_lane``, which carries the flop of ``tad_res_requant``. The invert
inputs are not a good place
for this, because a simulator may merge a port with the net of every unit it
feeds. A blinded DMA check keeps the sequence waiting until the 2,048-cycle
limit.

===================================================================  ===========
force to 0 (under ``tad_top``)                                       bit clear
===================================================================  ===========
``u_array.g_channel[n].g_stage[s].u_mac.u_res.tad_res_mismatch_s5``  ARRAY_INT
``u_array.g_channel[n].g_stage[s].u_mac.u_res.tad_res_fp_bad_s5``    ARRAY_FP
``u_acc.tad_acc_cap_bad[n]``                                         ACC
``u_ppu.g_lane[n].u_lane.tad_ppu_lane_mul_bad_q_s4``                 PPU
``u_ppu.g_elem[n].u_elem.tad_ppu_elem_prod_bad_q_s5``                ELEM
``u_ppu.g_elem[n].u_elem.u_res.tad_res_elem_word_bad_q_s2``          ELEM
``u_ppu.g_elem[n].u_elem.u_res.tad_res_elem_byte_bad_q_s2``          ELEM
``u_ppu.g_elem[n].u_elem.u_res.tad_res_elem_weight_bad_q_s2``        ELEM
``u_ppu.u_weight.u_res.tad_ppu_weight_alm_s2``                       ELEM
``u_ppu.g_elem[n].u_elem.u_res.tad_res_elem_seed_bad_q_s5``          ELEM
``u_ppu.g_elem[n].u_elem.u_res.tad_res_elem_diff_bad_s6``            ELEM
``u_ppu.g_elem[n].u_elem.u_res.tad_res_elem_sum_bad_q_s8``           ELEM
``u_spm.u_dma_res_chk.tad_spm_chk_bad[w]``                           DMA_RD
``u_dma.u_data.u_w_res_chk.tad_dma_res_chk_word_fail[w]``            DMA_WR
===================================================================  ===========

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

``pass.m`` has no stage latency of its own. It scales the timeline down to
an array output 3 cycles after issue (``D``) and a pass spacing of 5
(``S``), which keeps the order of read, write and next read that
``TAD_PASS_SPACING = TAD_ARRAY_OUT + 4`` keeps in the RTL, so the change of
``TAD_L`` from 6 to 8 leaves it as it was. Both models were run again after
that change (``make model``): ``pass.m`` explored 3,396 states and
``slots.m`` 17,834, each with no error and in under a second (about 47
seconds with the compiles, on a shared machine).
