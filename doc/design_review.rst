Design review
=============

The plan was reviewed before design work by reviewers who had only the
requirements and the plan, and it was reviewed a second time later from the
same material. Each row below is a fault they showed with a concrete case,
the fix we made (or why none), and the test or run that covers it. A test
marked planned does not exist yet; a part marked not built is listed in the
README's known issues.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 1
     - 3x3 convolution 28x28x32 to 64 with DRAM output and the channel group
       as the outer loop: each C tile holds half of every pixel, so STORE
       sends 2-beat bursts and the job reaches about 45% against 75%.
     - high
     - Pixel tile outer, channel group inside; a C tile holds whole pixels
       and leaves in 32-beat bursts. B is loaded once per job when it fits.
     - ``conv_util`` (150-cycle memory, random backpressure, checks that at
       least 90% of the write bursts are 32 beats long)
   * - 2
     - At a group change the first rows of group n+1 take their bias while
       about 60 rows of group n still need group n's scale and shift. One
       parameter table either requantizes them wrongly or stalls about 65
       cycles per change.
     - high
     - Double-buffered parameter table, select bit travelling with the row,
       a half reloaded only after its last row has left the post-processor.
     - ``gemm_groups``, ``gemm_resident_util``, model ``pass.m``
   * - 3
     - Unsigned INT8 input with zero point 128 and padding 1: padding made of
       zeros is off by 128 per padded tap at the corners.
     - high
     - Per-job pad value (the input zero point) for spatial padding.
     - ``conv_pad_zp``
   * - 4
     - 3x3 depthwise: nothing predicts the lane product's residue, so either
       every depthwise job raises ``alarm_ue`` or a stuck lane multiplier
       goes unseen.
     - high
     - Each depthwise lane predicts carried residue plus r(a)r(w) with the
       wrap correction.
     - ``dwconv_residue`` (planned; depthwise is not built)
   * - 5
     - A self-test of one INT8 row leaves the DMA FIFO, FP, element-wise and
       accumulator checkers without traffic, so the test fails on every reset
       or skips checkers.
     - high
     - A sequence that reaches every checker, a sticky fired bit per checker,
       pass when all are set.
     - ``selftest``, ``selftest_fail``
   * - 6
     - STORE reads a word with a single-bit error, the corrected write-back is
       queued, a newer tile writes the word, and the queued write-back puts
       the old data back with valid check bits.
     - high
     - A pending corrected write-back is cancelled by any write granted to
       the same word after the read that found the error.
     - ``tb_spm`` (write from another port before the write-back is
       granted); ``eltwise_inplace_ce`` (planned)
   * - 7
     - Reset in mid-traffic with 12 of 32 write beats sent: the memory still
       expects 20 beats, the next job's data completes the old burst.
     - high
     - ``rst_n`` is the reset of both AXI interfaces and is asserted with
       the interconnect, memory and host; a non-global reset needs an idle
       engine.
     - ``reset_midjob``
   * - 8
     - The output-buffer credit loop is about 64 cycles, so 64 entries leave
       no slack and each write-back grant lost to the A stream becomes a lost
       issue cycle.
     - medium
     - 128 entries.
     - ``gemm_resident_util``; ``gemm_wb_conflict`` (C tile on the A
       stream's bank pairs)
   * - 9
     - A B half frees only when the previous pass leaves stage 7, so passes
       shorter than about 8L + CHANNELS + 10 rows stall.
     - medium
     - None: a third weight buffer costs area and neither target has such
       passes. The minimum full-rate pass length is stated.
     - ``gemm_short_tile`` (results); the performance figure is planned
   * - 10
     - BF16: one product exactly cancels the incoming value and the other is
       2^-100; any finite window has dropped the small term into the sticky
       bit, so the result is far more than one ulp off.
     - high
     - The window and sticky rule are fixed and the bound is stated with the
       exact condition under which it holds; the case is named. The
       requirement is not rewritten.
     - ``mac_fp_cancel`` in ``tb_mac`` (make targets
       ``known-mac-fp_cancel-large`` and ``-small``), which reports the miss
       against the rational sum; listed as a known issue against the
       requirement
   * - 11
     - FP8 with a channel count that is not a multiple of the row: a stale
       padding byte can be an E4M3 NaN and poisons the sum.
     - high
     - ``tad_opf`` forces A elements beyond the channel count and B elements
       beyond K to zero.
     - ``tb_opf`` (INT8 masking, E4M3 over stale 0x7F bytes, BF16
       masking), ``gemm_ragged`` and ``conv_small`` (INT8),
       ``conv_fp8_nan_pad`` (E4M3 with every padding byte 0x7F)
   * - 12
     - Abort while a C tile waits for a C slot: STORE is stopped and never
       frees the slot, so the drain never ends.
     - high
     - On abort the output buffer is discarded, not written.
     - ``abort_midjob``

Model checking
--------------

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - M1
     - The DMA accepts a read transfer while the done of the previous one is
       still on its way, so a LOAD bounded by the DMA's ready overruns its
       record of what each outstanding read fills.
     - high
     - LOAD and STORE bound their transfers by their own outstanding count.
     - model ``slots.m``; ``gemm_dram_bp``
   * - M2
     - A job ends on its last C tile while the release of its last B slot is
       still on the way; the release lands in the next job's count.
     - high
     - A job ends only once every slot is back.
     - model ``slots.m``; ``gemm_dram_bp`` (jobs back to back)

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - S1
     - A stuck bit in the A row counter of ``tad_opf`` reads row 0 for row
       16. The word has valid check bits and its residue is generated after
       decode, so every check passes and a wrong output is written with no
       alarm. Wrong accumulator or write-back addresses and RAM decoder faults
       behave the same way.
     - high
     - The delayed lockstep is extended to the ``tad_opf`` address and issue
       control and to the accumulator and write-back address control, and the
       word address is folded into the check bits of both RAMs. The fold is
       built, and the lockstep covers the A address generator of ``tad_opf``
       and the write-back control of ``tad_ppu``. The issue control and B
       loader of ``tad_opf``, the accumulator address control and the PPU
       pixel address counters are not under lockstep yet, and the
       specification lists them as uncovered.
     - ``tb_spm`` (wrong line and wrong bank pair), ``addr_fault_a``,
       ``addr_fault_wb``; ``addr_fault_acc`` is a listed known failure
   * - S2
     - A 3x3 INT8 convolution of 512 channels on the small build needs 72 KiB
       per B group, 144 KiB for two slots in a 128 KiB scratchpad; K cannot
       be split across jobs because pass 0 always starts from the bias.
     - high
     - A B slot holds a run of K passes of one group (descriptor word 28);
       the accumulator keeps the tile across runs and the parameters come
       with the first run.
     - ``gemm_ragged`` (K-run case)
   * - S3
     - An upset in the DMA beat counter ends a 32-beat write after 16 beats;
       the faulty controller drains the abort itself, the memory waits
       forever, and only a reset of the interconnect recovers.
     - high
     - An independent burst tracker at ``m_axi`` checks the DMA's ``wlast``
       against the burst length, completes accepted bursts in the fatal state
       and then reports that the engine alone can be reset (STATUS.DRAINED).
     - ``fatal_burst_drain``
   * - S4
     - An upset clears the outstanding-write count as job N stores its last
       tile; job N reports success and the lockstep mismatch two cycles later
       hits job N+1.
     - high
     - Completion, interrupt and head update wait a fixed 16 cycles after the
       last response; any safety event in that window fails the job. The
       hold count is reloaded outside the hold, and an end state reached by
       an upset reports nothing.
     - ``end_hold_alarm`` (residue events 1, 8 and 15 cycles after the last
       write response, and the double-bit error sweep), ``end_hold_lockstep``,
       ``end_hold_lockstep_after_abort``, ``end_hold_state_bit1``,
       ``end_hold_state_bit2``
   * - S5
     - After an error, resume could mean repeat or skip the failed
       descriptor, and each reading breaks a driver written for the other.
     - medium
     - RESUME repeats the descriptor at the head; SKIP advances the head by
       one while halted.
     - ``resume_repeats``, ``axi_err_read``
