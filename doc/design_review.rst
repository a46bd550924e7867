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
     - ``dwconv_residue`` (one product bit of lane 3 upset in four rows
       in a row, then a longer layer that must raise no alarm)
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
       granted); ``eltwise_inplace_ce``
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
     - The window is 97 bits, and when exactly one term is cut and the
       others add up to zero the stage takes that term alone (the isolated
       term rule), so every normal result is within one ulp.
     - ``mac_fp_cancel`` and random rows of terms that cancel beside a cut
       term in ``tb_mac`` (``make unit-mac-large`` and ``-small``), against
       the model and the rational sum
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
       control and to the write-back address control, and the word address
       is folded into the check bits of both RAMs. The lockstep covers the A
       address generator, the row issue control and the B loader of
       ``tad_opf`` and the pixel address counters and write-back control of
       ``tad_ppu``. In place of a
       lockstep of the accumulator address control, the row parity is
       carried from issue and checked at the RAM write port, and the code
       also folds a pass generation that flips on every writing pass, so a
       lost or misdirected write leaves a stale word that the next pass
       flags. The specification lists the gaps of the generation check and
       the control that no copy covers.
     - ``tb_spm`` (wrong line and wrong bank pair), ``addr_fault_a``,
       ``addr_fault_issue``, ``addr_fault_b``, ``addr_fault_wb``,
       ``addr_fault_pix``, ``addr_fault_acc``, ``addr_fault_acc_lost``,
       ``addr_fault_acc_rd``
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

Lane review
-----------

The depthwise and element-wise lanes were reviewed on their own, from the
requirements and the plan, before their RTL was written.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - L1
     - ELTWISE add of a 7x7x32 tensor in tiles of one output row. Each group
       is an A command and a B command of seven rows, and the pass-spacing
       interlock only spaces passes inside one command. Row 0 of the B
       command is issued seven cycles after row 0 of the A command and reads
       accumulator row 0 at issue, two cycles before the lane writes
       ``x_a`` there at t + 9. The result combines ``x_b`` with an older
       word, which is silent when an earlier job left a valid value there
       and usually an ECC_UE abort on the first job after reset. Every tile
       of fewer than ten pixels fails, a 1x1 tensor or a short last tile
       included.
     - high
     - The interlock also spaces the first pass of a command without
       ``first_run`` from the last pass of the command before it. Lane rows
       only need their write at t + 9 to land before the read, so a lane job
       can use a spacing of ten cycles. K runs of array jobs take the same
       rule.
     - ``eltwise_short_tile``, one-row tiles of a 7x7 tensor and
       a 1x1 tensor as the first job after reset
   * - L2
     - 3x3 DWCONV with bit 9 of channel 12's word on
       ``tad_ppu_lane_wr_data`` stuck at 1, after the lane's result check in
       step 5. Taps 0 to 7 write a wrong sum, the encoder gives it valid check
       bits, and the next pass generates its residue from the stored word at
       the read. The last pass and the requantizer agree with that residue,
       so the output is wrong with no alarm. Nothing in the plan compares
       ``tad_ppu_lane_wr_res`` with the data on the accumulator write path.
     - high
     - ``tad_acc`` checks each lane write word against
       ``tad_ppu_lane_wr_res`` before the encoder, as it checks array
       results. The lane sends its predicted residue, not one generated from
       its output register.
     - ``dwconv_lane_wr_fault``, bit 9 of channel 1's lane write word
       flipped for 16 cycles in a middle pass
   * - L3
     - ELTWISE max with signed inputs, scales of 1 and zero points of 0, and
       the compare result of lane 0 stuck at "take the seed". For a = -5 and
       b = 7 the lane returns -5. The check only asks that the result match
       the residue of the operand the lane chose, and it chose the seed, so
       the wrong maximum passes with no alarm. Minimum fails the same way,
       and so does a fault that flips the compare the other way.
     - high
     - The lane forms ``seed - m`` in its residue-checked subtract path for
       maximum and minimum too, and the sign of that difference must agree
       with the select. A disagreement raises the residue alarm.
     - ``eltwise_minmax_select_fault``, lane 0's select register flipped
       for a few cycles in a max job and in a min job, each resumed and
       checked in full
   * - L4
     - ELTWISE add with unsigned inputs and ``za`` = 128, and bit 4 of
       ``d = x - za`` in lane 9 stuck at 0. Step 2 forms ``d`` and the
       operand residues side by side, and the plan gives no source for
       ``r(d)`` other than ``d`` itself. The product check and the sum check
       then agree with the wrong value and the output is wrong with no alarm.
       The sign extension of ``a``, the byte select by ``lane_base`` on the
       small build and the byte taken from the weight word before its own
       residue is stored fail the same way.
     - high
     - Operand residues come from checked words only. The lane computes the
       residues of the four bytes of the checked row register (they must add
       up to the word residue, because 256 is 1 mod 3), selects one with the
       select of the byte and compares it with the residue of the selected
       byte. ``r(d)`` is
       predicted as ``r(x) - r(z)``, and the scales and zero points come from
       ``tad_cmd`` with residues of their own. The weight byte is handled in
       the same way.
     - ``make unit-elem-large`` and ``unit-elem-small`` plant faults on the
       row word, the selected byte and the stored weight byte; no test forces
       ``d``, the sign extension or the small-build byte select
   * - L5
     - ELTWISE multiply with ``sb`` = 3, so every ``x_b`` is a multiple of 3,
       and bit 6 of lane 4's seed stuck at 1 between the accumulator read and
       the 27 x 26 multiplier. The product check predicts
       ``r(seed) r(m) = 0``, the wrong product is also 0 mod 3, and channel 4
       is wrong at every pixel with no alarm. The lane has no transport check
       on the seed, which only the sum checks of the other operations cover.
       The ``m`` input of that multiplier escapes in the same way when
       ``x_a`` is a multiple of 3, and so does the ``a`` input of a depthwise
       lane whose weight is a nonzero multiple of 3.
     - high
     - The lane checks the seed's transport residue at its input register,
       as a float stage does for its incoming word, and checks the residue
       of ``m`` again where it enters the 27 x 26 multiplier. The
       multipliers' own input pins are then left, as for the array, and the
       specification lists them as uncovered.
     - ``eltwise_mul_seed_fault``, ``sb`` = 3 with bit 6 of lane 4's seed
       register flipped for a few cycles (the depthwise case with weights of
       3 and the ``m`` input are not tested)
   * - L6
     - ELTWISE add written in place over A in DRAM. Tiles 0 and 1 are stored,
       then an SLVERR on the read of tile 2's band fails the job. The driver
       writes RESUME, which the specification offers for a failed job, the job
       runs again from tile 0, and tiles 0 and 1 now hold ``a + 2b``. The
       retried job ends as a success. A resident A has the same problem after
       any failure.
     - high
     - The specification states that a failed in-place job has overwritten
       part of A and must not be resumed. The driver skips it and reruns the
       layer that produced A. ERR_INFO gets a bit that is set when the
       failed job had already written output.
     - ``eltwise_inplace_resume``, DRAM and resident A skipped, restored
       and run again (the ERR_INFO bit is not in the specification and is
       not checked)
   * - L7
     - ELTWISE multiply with signed inputs, scales of 1, zero points of 0,
       a = -1 and b = 1. The first pass stores ``x_a`` = -1 as 0xFFFFFFFF,
       whose carried residue is 0, because a word's residue is that of its
       unsigned value. The product -1 has residue 2, so a prediction of the
       carried seed residue times ``r(m)`` raises RESIDUE on correct data and
       most signed multiply jobs abort. A minimum that chooses a negative
       ``m`` is off by one in the same way.
     - medium
     - Wherever a word is used as a signed operand, its residue is the
       carried residue minus one when bit 31 is set (2^32 is 1 mod 3), and a
       negative ``m`` stored as a 32-bit word gets one added.
     - ``eltwise_mul_signed``, all five operations on signed
       inputs of both signs
   * - L8
     - Lane 3's product residue comparator has a stuck-at-0 output. The
       self-test has no step that reaches the lane checkers and passes, and a
       later fault in lane 3's multiplier corrupts depthwise outputs with no
       alarm.
     - medium
     - A lane step in the self-test runs one depthwise row and one
       element-wise pair with each lane prediction advanced by one. A new
       fired bit needs every lane's product, sum and transport checks, as an
       AND over the lanes like the PPU bit.
     - ``selftest_fail`` (lane 3's product check blinded); the lane
       transport checks have no invert input and are not reached
   * - L9
     - Software writes ``CTRL.SELFTEST`` after a DWCONV job. The self-test
       replaces only the formats of the configuration, so
       ``tad_cmd_cfg_mode`` is still 1 and its rows go to the lanes. No row
       reaches the array or the accumulator check, ARRAY_INT, ARRAY_FP and
       ACC stay clear, and a healthy engine raises ``alarm_ue``.
     - medium
     - The self-test also forces ``cfg_mode`` to 0 for its array tiles.
     - ``selftest_after_lane_job``, after a DWCONV and after an ELTWISE
       job, then a DWCONV job checked in full
   * - L10
     - ELTWISE of an 8x8x32 tensor in two tiles with B in DRAM and 4 KiB B
       slots. Descriptor checks say B is loaded once when every group fits in
       one B slot, and all of B (2 KiB) fits, while Tiling says element-wise B
       moves one band per tile. Under the first rule tile 1 is combined with
       tile 0's B.
     - low
     - The load-once rule is stated for weights only, and ELTWISE loads B
       per tile like A.
     - ``eltwise_dram_tiles``
   * - L11
     - In-place ELTWISE with INT4 output over A in DRAM, 64 channels on the
       large build. In place needs C to use A's 64-byte pixel stride, but the
       padded INT4 output pixel is 32 bytes and a DRAM output pixel stride
       must equal it, so the job fails SHAPE. In-place INT4 output over DRAM
       works only up to 32 channels on either build.
     - low
     - The specification allows in-place INT4 output over DRAM only when A's
       pixel stride equals the padded output pixel, and says so next to the
       in-place rule.
     - ``eltwise_inplace_int4``, resident and DRAM

Third review
------------

This review covers the architecture changes of this release: the stage
latency of 8 cycles with the bypass flags carried from stage to stage, the
two-cycle lane multiply, the self-test that reaches every lane check, the
abort of a descriptor check and of the slot counts, the B loaded once in two
transfers with the two-cycle STORE address step, and the parity on the PPU
row address. It was done from the requirements and the two specification
documents alone, after the RTL of these changes had been written.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - T1
     - INT8 CONV with padding 1, pad value 0 and a nonzero bias. For the
       corner pixel, pass 0 reads a padding row, so every product of stage 0
       is zero and stage 0 sets its zero flag while its sum is the bias. The
       plan has ``tad_res_stage`` decode the incoming word again and raise
       the transport alarm when the flags disagree with it, and it does not
       limit this to float rows. Read as written, stage 1 sees a nonzero word
       with the zero flag and the job ends with TRANSPORT on correct data. An
       INT32 sum whose bits look like an infinity or a NaN (0x7F800000, for
       example) trips the same check. The interface also says the flags are
       those of the output word, which an integer row's zero flag is not.
     - medium
     - fixed in the documents: both now state that the re-decode check acts on float
       rows only, as the integer path ignores the flags it receives
     - ``int_flag_words`` (the padded INT8 CONV with no zero bias, and an
       INT32 GEMM whose outputs are the bias words 0x7F800000, 0x7FC00000,
       0xFF800000 and 0x7F800001)
   * - T2
     - The issue rule in Operand fetch and issue spaces row q only from the
       previous pass of the same command. The rule of L1 (spacing the first
       pass of a command without ``first_run`` from the command before it)
       is not in the plan, so a K run that follows a run of 16 rows reads
       its seeds about 50 cycles before they are written. L1 also allows a
       lane job a spacing of ten cycles. With ``TAD_ELEM_LAT`` now 7 the
       lane write lands at t + 10, so for a 1x1 ELTWISE tensor the B row
       issued at t + 10 reads accumulator row 0 in the cycle that ``x_a`` is
       written, and the plan states no read-during-write outcome for
       ``tad_acc``.
     - medium
     - fixed in the documents: Operand fetch and issue spaces row q from the
       pass issued last, whichever command it belonged to, by
       ``TAD_PASS_SPACING`` for array and lane jobs alike, and shows why
       older passes need no term. The issue control already kept the row
       count of the previous pass across commands, so the RTL is unchanged
     - ``eltwise_1x1_first`` (a 1x1 tensor first after each reset, and four
       back to back), ``gemm_krun_short`` (K runs after runs of 1 to 40 rows
       with resident operands), ``eltwise_short_tile``, ``gemm_ragged``
   * - T3
     - 3x3 DWCONV on the large build with tiles of 100 pixels. Tiling in
       the interface says depthwise passes stall only below about 90 rows,
       which was the large-build figure at L = 6. At L = 8 a full-rate pass
       needs ``TAD_ARRAY_OUT + TAD_CHANNELS + 6`` = 105 rows (89 on the small
       build), and the weight reload follows the B rule, so from the third
       pass on every pass waits about five cycles for its weight half.
     - low
     - fixed in the documents. The first fix gave 105 rows on the large
       build and 89 on the small, but a pass of that length still waited on
       its B half. An accounting of the reload term by term (microarchitecture
       document, Minimum full-rate pass length) found one cycle more, so the
       interface now gives ``TAD_ARRAY_OUT + TAD_CHANNELS + 7``, 106 rows
       large and 90 small, plus one row for each weight read that loses its
       bank pair during the reload. The accounting also showed that the hold
       timer freed a B half one cycle later than it needed to. Release 1.0
       kept that timer because its sign-off figures were measured with it.
       The release after it frees the half in the cycle its last row leaves
       the array, which brings the figure back to
       ``TAD_ARRAY_OUT + TAD_CHANNELS + 6``, 105 rows large and 89 small.
     - ``dwconv_short_pass`` (passes of the full-rate length, one row short
       and six rows short, against a longer reference, with the lost B
       grants counted by the testbench)
   * - T4
     - The read-modify-write budget of two passes on one row cannot be
       recomputed. Row q is read at t, written at t + ``TAD_ACC_WR_LAT`` and
       read again by the next pass no earlier than t + 71, but neither
       document gives ``TAD_ACC_WR_LAT``, ``TAD_SEED_LAT`` (3 only by
       subtraction from 67) or ``TAD_ELEM_WR_LAT``. Pass generation still
       names the write row register ``tad_acc_wr_idx_s53``, which by the
       suffix convention is t + 53, fourteen cycles before the stage 7 result
       exists at t + 67.
     - low
     - fixed: the row timeline gives ``TAD_SEED_LAT`` 3,
       ``TAD_ACC_WR_LAT`` 69 and ``TAD_ELEM_WR_LAT`` 10, a write is seen
       from t + 70, one cycle before the earliest read at t + 71, and the
       result side of ``tad_acc`` is named ``_s68``, ``_s69`` and ``_s70``
       (``tad_acc_wr_idx_s69``)
     - ``tad_acc_checker`` (read after the write has landed, read spacing)
       in every top-level test; ``acc_pass_spacing`` (passes of 64, 70, 71
       and 72 rows with resident operands, so a 71-row pass reads each seed
       at t + 71); ``pass.m`` runs a scaled timeline
   * - T5
     - A testbench blinds ``tad_spm_chk_bad[0]``. The DMA step waits until
       the 2,048-cycle limit, and the microarchitecture then runs the
       lockstep step (the flip cycle and nine more), so STDONE is set about
       2,058 cycles after the start with only DMA_RD clear. The interface
       says the self-test fails if it has not ended within 2,048 cycles,
       which a testbench written from it reads as STDONE by cycle 2,048 with
       the lockstep bits not yet reached.
     - low
     - fixed in the documents: the interface says that the limit bounds the wait for the DMA
       bits and that the lockstep step still follows, and gives the end
       step by step, 2,073 cycles after the ``CTRL.SELFTEST`` write (the
       2,058 above leaves out the start, the cycle that sees the limit, the
       settle after the DMA step and the two cycles of the end)
     - ``selftest_dma_limit`` (each DMA check blinded, ``irq`` rises
       exactly 2,073 cycles after the ``CTRL.SELFTEST`` write)
   * - T6
     - During the depthwise step of the self-test a real upset moves the
       residue of lane 5's row word by 2. The inverted check fires as it
       would on good data, ``tad_res_alarm`` holds the lane transport alarms
       back for the whole self-test, and ELEM is set, so the self-test passes
       and nothing is reported. The interface says a transport error found
       during the self-test outside the DMA step is reported as usual.
     - low
     - fixed in the documents: the interface (Self-test) and Start-up
       self-test say that the lane transport alarms are held back for the
       whole self-test, so a real error there is not reported
     - ``selftest_lane_upset`` (the residue of row word 1 moved from 0 to 2
       on the depthwise row, after the same upset has ended a DWCONV job
       with TRANSPORT)
   * - T7
     - A descriptor with an illegal opcode is fetched, and software writes
       ``CTRL.ABORT`` one cycle after the last beat, while the check runs.
       The documents give the priority only for causes in one cycle and for
       an abort during the fetch. They say nothing of how many cycles the
       check takes, that an abort drops it, or that the slot counts are
       cleared during the drain, so a test written from them cannot tell
       whether the job ends with ABORT (ERR_ADDR zero) or OPCODE (ERR_ADDR
       the descriptor address).
     - medium
     - fixed in the documents: the interface (Descriptor ring and doorbell,
       and the table of requests that meet) gives the check as 29 to 333
       cycles after the last beat and an abort up to and including its
       report as ending the job with ABORT and ERR_ADDR zero; Command
       processor gives the cycles of the check, the abort that drops it and
       the slot counts held at two free and none full during the drain. The
       RTL already behaved so.
     - ``abort_desc_check`` (an abort taken at each cycle from six before the
       last descriptor beat to four after the report, then a job with
       streamed operands)
   * - T8
     - The condition for loading B once is stated three ways. Take the
       28x28x32 to 64 convolution of ``conv_util`` with 12 KiB B slots, so a
       group (9,472 bytes) fits one slot but both groups do not. Tiling says
       B then streams and is read again for each of the four tiles
       (75,776 bytes). Descriptor checks (every group fits in one slot) and
       Command processor (the staging region holds every group) load it
       once in the two transfers of this release (18,944 bytes). The DMA
       read byte counter and the utilization differ between the readings.
     - low
     - fixed in the documents: the RTL loads B once when one B slot holds
       every group of the layer together, so Tiling now states that rule
       once, Descriptor checks refers to it, and Command processor uses the
       same words. The conv_util case above streams B, as Tiling said.
     - ``conv_b_once`` (the conv_util layer with A resident and B slots of
       the whole B, 32 bytes less and 12 KiB, counted by DMA_RD_BYTES)

We found no fault that we could show in the two-cycle lane multiply with its
result check a cycle after the lane output. Nor did we find one in the split
of a B loaded once and the two-cycle STORE address step, apart from the
condition in T8. The parity on the PPU row address held in every case we
worked, including word-select faults and multi-entry rows.

Scrubbing review
----------------

The plan for background scrubbing was reviewed in the same way before its
RTL was written. The reviewers worked through a scrub that meets port
traffic, injections, queued corrections and faults in its own control.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - S1
     - The scrub reads row 0x100 with a correctable word, and a flipped bit
       of the scrub's carried address sends its write-back to row 0x140 with
       a valid code word, so later reads of row 0x140 return wrong data with
       no alarm.
     - high as the plan read
     - none needed in the design. Both RAM codes fold the word address into
       the check bits, and every address difference decodes as
       uncorrectable, so the misdirected word reports ECC_UE at its next
       read. The interface (Background scrubbing) says what a fault in the
       scrub's control can and cannot do. The scrub never writes an
       uncorrectable word, so no pattern of its own can become a valid code
       word at another address.
     - ``scrub_misdirect`` (the scrub's write-back line forced to another
       line, then a job reading that row ends with ECC_UE)
   * - S2
     - An uncorrectable word in a free region that no job rewrites is
       reported on every sweep (every 16,384 cycles on the small build at
       interval 1), so the interrupt and ``alarm_ue`` never stay cleared and
       hide a new word, and the counter counts sweeps.
     - medium
     - each word is reported once until it is rewritten. We chose a table
       of 8 reported words, cleared entry by entry by a port write, over a
       poison pattern, because a poison code word written to a wrong
       address could decode there as a valid word. A word found while the
       table is full is reported on every sweep, and SCRUB_UE.FULL shows it.
     - ``scrub_ue_once`` (one report over several sweeps, a second word, a
       rewritten word that goes bad again, a job reading the word ends with
       ECC_UE and the engine runs the next job), ``scrub_ue_table_full``,
       ``tb_scrub`` test ``ue_table``
   * - S3
     - Software injects a one-bit error at X and a later job reads X, but
       the scrub has corrected X in between, so the port sees no error and
       the path under test looks dead (and a two-bit injection is reported
       twice).
     - medium
     - the word the last injection was taken on is left alone by the scrub
       until a port reads or writes it.
     - every injection test rerun with the scrub at interval 1 and the same
       expected events (the ``+scrub`` entries of the test list),
       ``tb_scrub`` test ``injected``. The rule protects one word only, so
       the reruns pause the scrub while any other bad word is in the
       scratchpad: from the job that reads a two-bit word to the job that
       rewrites it, and while more than one injected word waits for its
       read. That is most of ``end_hold_alarm`` and the loads and job of
       each ``spm_contention_ecc`` round.
   * - S4
     - The scrub checks for four free entries of the ports' corrected
       write-back queue when it reads, but port reads already in flight
       push their corrections first, so a scrub correction is dropped or the
       queue overflows.
     - low to medium
     - the scrub keeps its corrections in write-back registers of its own,
       under the cancel rule, and reads no further row until they are
       written or cancelled.
     - ``tb_scrub`` tests ``corrections`` (port corrections filling the
       queue while the scrub corrects) and ``newer_write``,
       ``scrub_ce_resident`` (single-bit errors in resident weights)
   * - S5
     - A port read queues a correction of X, a second upset hits X before
       the write-back, and the scrub reports X as uncorrectable although the
       queued write-back then repairs it: a false ``alarm_ue``.
     - low
     - a word with a live entry in the corrected write-back queue is not
       reported.
     - ``tb_scrub`` test ``double_queued``

