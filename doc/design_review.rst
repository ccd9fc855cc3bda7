Senecio-EC design review
========================

Each row is a case that broke the plan as first written, worked through step
by step. It gives the severity, the change that fixed it and the test or run
that covers it. A test marked planned belongs to a unit that is not built
yet, and the row stays open until that test passes.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - ``reset_req`` rises at beat 40 of a 128-beat write burst. The slave
       raises waitrequest, the master stops after its two allowed beats, and
       the burst is never finished or answered. After reset the slave takes
       beat 43 as a new command.
     - high
     - The slave drains before reset. Waitrequest rises only between
       commands, an open burst completes and is answered, commands taken
       under the allowance are answered with SLAVEERROR and do nothing, and
       pending reads return. The specification gives the lead of
       ``reset_req`` over ``reset`` (``SEC_RESET_REQ_LEAD``).
     - ``csr_reset_req``, ``top_reset_req``
   * - 2
     - A swap exchanges the DFE taps at the end of the wavefront, but the
       level tables of taps 1 and 2 are rebuilt some symbols later. Those
       symbols use the old c1 and c2 with the new c3 to c24.
     - high
     - Level tables belong to the bank. The shadow tables are built from
       the shadow coefficients and exchanged with them.
     - ``slicer_pam16_400``, ``slicer_pam16_200`` (switch at M),
       ``top_swap_400``, ``top_swap_200``
   * - 3
     - Every filter switches in the same cycle, but one decision combines
       replica, FFE, FEXT and DFE outputs from different cycles, so about 12
       decisions mix old cancellers with new equalizers.
     - high
     - Each filter starts its wavefront at an offset so that all of them
       switch at one decision index M, which the specification defines
       from the swap command.
     - ``csr_swap`` (i0, S and the mark), ``chain_echo_small``,
       ``ffe_datapath_400``, ``fext_datapath_400``, ``top_swap_400``,
       ``top_swap_200``
   * - 4
     - The FFE and DFE update every tap on every symbol through a
       read-modify-write of two or more cycles. Updates overwrite each
       other, and the effective step depends on the rate.
     - high
     - FFE and DFE taps accumulate in place in one cycle. A canceller group
       read-modify-write completes within seven cycles, before the group is
       read again.
     - ``ffe_adapt_400``, ``ffe_adapt_200``, ``adapt_unit_400``,
       ``adapt_unit_200``, ``top_adapt_400``, ``top_adapt_200``,
       ``top_adapt_400_full``
   * - 5
     - The adapter reads a group just before a swap and writes it back after
       the tap has exchanged, overwriting the value just loaded.
     - high
     - The swap request freezes adaptation, and the wavefront starts only
       after the update pipeline has drained. A bound assertion checks that
       no adapter write lands during a wavefront.
     - ``csr_swap`` (freeze and start beat), ``top_swap_adapt_400``,
       ``top_swap_adapt_200`` with the bound assertion that no group write
       reaches a chain during its wavefront
   * - 6
     - A rate change right after a swap request starts INIT, whose writes
       land in the live bank mid-wavefront and then move to the shadow. A
       snapshot or a reset during the wavefront mixes sets in the same way.
     - high
     - The swap has sole use of storage. A swap during INIT or capture and a
       capture during a swap answer SLAVEERROR, a retrain waits for the
       wavefront, and a running wavefront completes under ``reset_req``.
     - ``csr_errors``, ``csr_reset_req``, ``top_reset_req``,
       ``train_swap_400``, ``train_rate_400`` (retrain deferred by a swap),
       ``top_diag_capture_400``, ``top_diag_capture_200`` (snapshot during a
       swap and swap during a snapshot), ``top_rate_change_short``
   * - 7
     - The live precoder coefficients are never initialized, so after
       power-up the precoder sends garbage and X circulates in its feedback
       in simulation. Loading the partner's coefficients needs a swap of
       every filter, which throws away the adapted receiver.
     - high
     - INIT zeroes the live precoder, the precoder history is reset, and a
       swap names a class (receive, precoder or both).
     - ``csr_swap`` (classes), ``thp_precoder_random_400``,
       ``thp_precoder_x_400`` (reset from unknown state, X never reaches
       ``m_txdac``), ``top_thp_random_init``, ``top_thp_swap_precoder``
   * - 8
     - In CANCEL the partner is silent, so a perfect canceller leaves zero,
       which slices to the nearest odd level with an error of 1. The
       end-of-CANCEL check never passes and training loops forever.
     - high
     - In CANCEL the monitor compares residual power with raw sample power
       (``CANCEL_CHECK``).
     - ``train_checks_400``, ``train_checks_200``, the ``model_startup``
       tests (the three cables at both rates, ``model_startup_long_400``
       failing on its decisions, known issue)
   * - 9
     - DFE tap 3 and FEXT lag 3 have to be multiplied and subtracted in the
       tail cycle, about 2.55 ns against 2.5 ns before wiring. FEXT lags 3
       to 5 from a chain arrive late.
     - high
     - DFE taps 2 to 4 and FEXT lags 2 to 4 are level-table muxes in the
       slicer, and the multiply-add chains start at lag 5.
     - ``make synth UNIT=sec_slicer`` at full size, ``slicer_full_400``,
       ``slicer_full_200``, ``fext_datapath_400``, ``fext_datapath_200``
   * - 10
     - Sign-error LMS whose smallest step is one 18-bit LSB settles at 35 to
       42 dB of cancellation, short of 45 dB.
     - high
     - Live adapted coefficients carry six guard bits below the 18. Taps
       and the management port see the upper 18 bits.
     - ``chain_echo_small`` (group port with guard bits),
       ``adapt_unit_400`` (24-bit updates), the ``model_startup`` tests
       (cancellation on the three cables at reduced size); ``make startup-acceptance``
       misses 45 dB at full size (known issue)
   * - 11
     - With a bulk delay of 31 symbols a pair's latency is 12 cycles plus 39
       symbols, over the bound.
     - medium
     - Bulk delay is applied less the smallest of the four settings, and
       latency is measured on the deskewed symbol.
     - ``front_ingress``, ``top_impulse_400``, ``top_impulse_200``
   * - 12
     - Two linked ports each wait for a silent partner in CANCEL, but
       neither goes silent, so neither can train its cancellers.
     - high
     - A QUIET state is added and ordered by role. The master runs CANCEL
       then QUIET and the slave QUIET then CANCEL. Quiet zeroes ``m_txdac`` and the transmit
       history, and both turns fit inside 400,000 symbols.
     - ``front_txhist`` (quiet), ``train_roles_400``, ``train_roles_200``,
       ``top_train_short``, ``top_link``
   * - 13
     - Echo and NEXT adapted from the plain slicer error can diverge,
       because the error has passed through the FFE. With FFE taps 0.6, 1,
       0.6 the response is negative near half the symbol rate and
       alternating tap errors grow.
     - high
     - The slicer error is filtered by the FFE taps in reversed time order
       and the regressors are delayed to match (``CTRL.FILTERED_ERROR``).
     - ``adapt_filtered_400``, ``adapt_plain_400``, ``model_filtered``,
       ``top_filtered_error``
   * - 14
     - In the THP build FEXT is fed folded decisions, which leaves an error
       of 32 times the FEXT tap on every modulo wrap.
     - medium
     - FEXT and the timing detector use unfolded decisions with the modulo
       count.
     - ``thp_fext_400``, ``thp_fext_200``, ``timing_thp_unit_400``,
       ``top_thp_fext_wrap``
   * - 15
     - The timing loop has no stable phase, because the adaptive FFE
       re-centres on any phase and cancels what the detector measures. The
       phase walks until the precursor span runs out.
     - high
     - The first precursor tap is held at ``FFE_HOLD.VALUE`` while the loop
       runs, in the RTL, the reference model and its float twin.
     - ``ffe_adapt_400``, ``ffe_adapt_200``, ``adapt_unit_400`` (hold),
       ``timing_drift_400``, ``timing_drift_200``,
       ``top_track_drift_long``
   * - 16
     - A write burst begun under the allowance after ``reset_req`` cannot
       drain, because its later beats are held off by waitrequest.
     - high
     - Its beats are discarded, waitrequest stays high and the burst stays
       unanswered until reset. If ``reset_req`` falls first the slave takes
       the remaining beats, discards them and answers SLAVEERROR.
     - ``csr_reset_req``
   * - 17
     - A read burst of 16 beats is taken, and a write to its last word is
       taken under the allowance two cycles later. With a fixed write
       latency the write lands before the burst reads that word, so the
       burst returns a value written after it was issued.
     - medium
     - Commands act in order. A write waits until every earlier read has
       returned its last beat. A later read waits only if it overlaps a
       held write, so mixed traffic keeps flowing.
     - ``csr_order``, ``csr_mixed``, and the ``D``, ``V`` and ``L`` trace
       records in every top-level test
   * - 18
     - A canceller group read for one update and the write of the update
       eight symbols earlier to the same group meet in one cycle at
       400 MBd, so the read misses the earlier step.
     - high
     - A group update lands three cycles after its decision cycle, five
       cycles before the same group is read again, and a bound assertion
       checks the spacing.
     - ``adapt_unit_400``, ``adapt_unit_full_400``, ``sec_adapt_chk``
   * - 19
     - An update decided just before INIT lands after INIT has zeroed its
       group, so a tap starts training from a stale value.
     - medium
     - INIT writes begin four cycles after INIT is entered, after every
       update decided before it has landed.
     - ``adapt_unit_400`` (INIT in mid-run), ``model_adapt``
   * - 20
     - A slave enters EQUALIZE with the unity FFE, so the soft values
       saturate and the timing detector sees a large bias that does not
       depend on the phase. The loop integrates it and the phase passes a
       whole symbol within the first decisions.
     - high
     - In EQUALIZE the loop takes a decision only if every selected pair is
       within two levels of its decisions on this beat and the one before.
       TRACK is not gated.
     - ``timing_acquire_400``, ``timing_acquire_200`` (fail on the loop
       without the gate), ``timing_unit_400``, and a slave start-up with a
       phase step in EQUALIZE (``top_track_step_after_cancel``)
   * - 21
     - Port valids, ``waitrequest`` and ``irq`` were gated with ``reset``
       combinationally, which puts the unbuffered reset net on output paths.
     - medium
     - Every port valid, ``waitrequest`` and ``irq`` comes from a register
       with a synchronous reset, idle from the cycle after reset is sampled.
     - ``top_reset_mid``, ``top_reset_req``, ``top_random_init``, the
       bound checkers' idle assertions, ``slicer_*`` reset tests
   * - 22
     - The 8-bit FFE copy that filters the canceller error was the top 8 bits
       of each tap (``F >>> 10``), too coarse for the taps of a converged
       line near 0.12, and truncated. With the echo and NEXT TRACK steps
       large, the tap errors grew in TRACK.
     - high
     - The copy is rounded and saturated at a programmable shift
       (``FILT_CFG.SHIFT``, reset 7), and INIT sets the FFE main tap to
       ``FFE_INIT`` instead of unity (0.156 then, 0.25 since row 38).
     - ``adapt_unit_*``, ``ffe_*`` (every shift), ``top_filt_shift``,
       ``top_track_ppm``, ``top_track_drift_long``
   * - 23
     - The leaky averages of the monitors floored the shift, so a residual
       power below ``2^LEAK`` LSBs read as zero and the CANCEL check passed on
       a line it should fail.
     - medium
     - The averages carry 8 fraction bits below the sample's LSB.
     - ``train_floor_400``, ``train_floor_200``, ``top_monitor_floor``
   * - 24
     - A loop whose phase keeps turning holds the detector average near zero
       and could claim lock.
     - medium
     - Lock also needs the integral term inside about 490 ppm, and the wait
       restarts on every decision with the average outside the window.
     - ``timing_spin_400``, ``timing_spin_200``, ``timing_slip_400``,
       ``timing_restart_400`` (mutant m038)
   * - 25
     - A ``CMD`` beat is judged three cycles before it acts, so a ``SWAP``
       judged in the cycle an INIT without a command is decided (AUTO_START
       after reset, or a restart that waited for a swap) was accepted and ran
       beside the INIT.
     - high
     - INIT due without a command counts as running for a ``SWAP``, as an
       accepted ``START`` or ``CAPTURE`` not yet acted already did.
     - ``csr_back_to_back``, ``top_capture_back_to_back``,
       ``top_swap_after_reset``, ``top_swap_restart_fire``
   * - 26
     - A slave starts training from reset. INIT leaves the first FFE
       precursor at 0 and a hold taken when the loop starts would keep that
       0, so the eye never opens, lock never comes and every retrain repeats
       it.
     - high
     - In EQUALIZE every FFE tap adapts freely until the timing loop first
       claims lock. From then the first precursor keeps its own live value,
       guard bits included, until the loop stops, so every retrain takes it
       afresh (``FFE_HOLD.SOURCE``, reset 1). A hold taken at the loop's
       first decision froze the tap while the FFE was still far from its
       fit. A decision sliced on PAM16 before EQUALIZE counts as a closed
       eye. Lock needs the eye open on every selected pair for the whole
       wait.
     - ``ffe_adapt_400``, ``adapt_unit_400``, ``timing_unit_400``,
       ``timing_spin_2500_*``, ``timing_spin_5000_*``, ``top_track_ppm_lock``,
       ``top_track_step_unaided``, ``top_link``
   * - 27
     - The CANCEL check compares the residual with raw power at 21 dB, but
       the residual carries the ADC noise and the schedule reaches its best
       cancellation only late, so the check fails and auto-retrain restarts
       CANCEL without end.
     - high
     - ``CANCEL_CHECK`` resets to 5 (15 dB), under every cable's raw
       echo-to-noise ratio (32.1 to 39.0 dB) and under what the reset
       schedule reaches at the end of CANCEL. The 45 dB figure is measured
       from the coefficient error against the cable model. Row 36 has
       since moved the reset back to 7 with a longer CANCEL.
     - ``make startup-acceptance`` (every check live, every case reaches
       TRACK), the ``model_startup`` tests
   * - 28
     - THP build in TRACK: FEXT takes the unfolded decision u, but the
       partner's line carries its precoded v, so the FEXT filter would have
       to learn F / (1 + B), a tail that 16 taps cannot hold.
     - medium
     - Lags 2 and 3 stay level tables on u, because they hold most of the
       FEXT energy and no recursion reaches them in time. Lags 4 to 17 take
       each partner pair's v, rebuilt from our decisions by a precoder
       recursion with the set we computed (``sec_fext_rebuild``), which
       sec_top places between the slicer and sec_fext.
     - ``thp_rebuild_400``, ``thp_rebuild_200``, ``thp_rebuild_residual``,
       ``top_thp_fext_track``
   * - 29
     - At the finest gears ``(x * 2^P) >>> s`` floors, so every positive
       regressor moves a tap by 0 and every negative one by -1 LSB, and in
       the THP build (smallest precoded value 2^-5) every tap drifts one way
       whatever the error sign.
     - high
     - Every step past the regressor's point is rounded with a dither word,
       a 20-bit LFSR per updater advanced 19 steps per use. Over one period
       the expected step is exact to within 2^-20 of a live LSB in every
       filter and both builds. Twenty steps per use would keep the word on a
       fifth of its states and bias the finest steps.
     - ``step_finest_dfe``, ``step_finest_thp``, ``model_units``,
       ``adapt_unit_*``, ``ffe_adapt_*``, ``slicer_*``, ``top_adapt_*``
   * - 30
     - Two linked THP ports: one side's software is late, so that port fails
       its exchange and restarts while the other enters TRACK and precodes
       into a partner in CANCEL. A retrain while a precoder swap is armed
       waits for a TRACK that never comes.
     - high
     - An EXCHANGE state of programmed length precedes TRACK in the THP
       build. A port enters TRACK only if its own precoder swap is armed
       (``CMD.ARM``) and software has set ``LINK.PARTNER_ARMED``, and
       otherwise restarts with ``retrain_req``. INIT and IDLE cancel an armed
       swap, and ARM is refused outside EXCHANGE.
     - ``train_exchange_400``, ``train_exchange_200``, ``csr_thp_arm``,
       ``csr_arm``, ``top_link_thp_rate_armed``, ``top_link_thp_late_arm``,
       ``top_link_thp_retrain_armed``
   * - 31
     - A slave whose far end moves faster than its loop can follow never
       locks, but its MSE stays near 1/3 level squared, because a sliced
       error is at most one level, so no ``MSE_DIV_THRESH`` that spares the
       long cable (about 0.26 level squared) catches it.
     - high
     - A slave counts the beats in a row that it spends in TRACK without
       lock. At ``LOCK_LIMIT`` (reset 32,768, eight lock waits) it sets
       ``DIVERGE`` and restarts like the MSE count.
     - ``train_diverge_400``; ``top_track_fast_2500_400``,
       ``top_track_fast_2500_200``, ``top_track_fast_5000_400`` and
       ``top_track_fast_5000_200``, which at the reset thresholds of row 44
       end TRACK by the MSE count before the lock count
   * - 32
     - THP build: the partner precodes with the training feedback set as it
       stands at the end of EQUALIZE, and nothing refines that set later.
       With 8,192-beat phases and ``GEAR_LEN_1`` at 2,048, EQUALIZE ends in
       gear 2, and the mid cable at 400 MBd reaches TRACK with 5,413 of
       8,000 decisions wrong.
     - medium
     - None in the design. The set's precision is fixed by the last
       EQUALIZE gear, so software that shortens ``EQUALIZE_LEN`` shortens
       ``GEAR_LEN_1`` with it. The specification says so beside the gear
       registers.
     - ``top_thp_startup_mid_400`` at the reset lengths
   * - 33
     - A slave that starts sampling 15 codes or more earlier than the linked
       tests' usual start slides its FFE main tap into the precursor taps
       from the first open eye, and its loop follows. It never claims lock,
       so the first-precursor hold never comes and ``phase_code`` runs away.
       A restart keeps the phase, so the linked THP restarts start there.
       At full size the same walk is slower, and the hold freezes a skewed
       first precursor just before TRACK.
     - high
     - While the first-precursor hold waits for its live value
       (``FFE_HOLD.ENABLE`` and ``SOURCE`` set), the loop keeps the phase
       still in EQUALIZE until 4,096 decisions in a row have seen an open
       eye, and the hold takes the tap at the first decision the loop takes.
       The held decisions still update the lock average and count, so lock
       can come with the first decision taken. Counting only the moving
       decisions would delay lock wherever EQUALIZE ends before the wait,
       as in the loaded-set tracking tests (EQUALIZE of 4,096 beats), whose
       count would start from 0 in TRACK. A programmed hold does not wait,
       so a loop facing a frequency offset follows it from the first open
       eye, as the tracking tests and the unit's closed loops do.
     - ``timing_ref``, ``timing_unit_400``, ``timing_unit_200``,
       ``timing_settle_400``, ``timing_settle_200``; at the top
       ``top_link_early``, ``top_link_thp_early``,
       ``top_link_thp_late_arm``, ``top_link_thp_retrain_armed`` and
       ``top_link_mid_400_full``
   * - 34
     - THP build: a slave tracking the mid-cable set takes a phase step of
       +20 codes. The folded slicer error rises from 0.04 to 0.33 level
       squared within 40 decisions, which is the MSE of random decisions,
       so the loop has nothing to follow. Because the modulo slicer folds
       every error into one level, the eye stays open on every pair and the
       detector average wanders near zero, so ``STATUS.LOCK`` stays set
       while 6,690 of 8,192 decisions are wrong, and a divergence threshold
       of one level squared is never reached.
     - high
     - Lock also needs ``MSE_p`` below ``LOCK_MSE`` on every selected pair
       (reset 0.297 level squared in the THP build, 0.5 in the DFE build),
       so a lost THP loop shows lock low and ``LOCK_LIMIT`` ends TRACK. The
       THP build resets ``MSE_DIV_THRESH`` to 0.297 level squared as well,
       between a healthy long cable (0.2 to 0.26) and a lost folded slicer
       (0.33 to 0.34), so a wrong set ends TRACK at reset values. Weighting
       the detector with the rebuilt partner symbol instead of u was tried
       and also fails the step, because the decisions are lost before the
       loop can act. Row 44 has since moved both resets to 0.148 in both
       builds.
     - ``top_thp_bad_set_retrain`` at reset values, ``timing_mse_400``,
       ``timing_mse_200``, ``timing_thp_mse_400``, the +20-code step by
       its retrain in ``top_thp_track_phase_step`` (row 44), and
       ``top_thp_track_fast_2500_400`` and ``top_thp_track_lock_loss``,
       whose lost loops at 0.27 to 0.30 level squared took lock back under
       the old resets and are refused at 0.148 (rows 41 and 44)
   * - 35
     - A slave whose start phase keeps its eye closed (half a symbol late
       is the worst) fails its EQUALIZE check. The loop took no decision, so
       the phase is where it started, and every retrain starts there again.
     - high
     - A slave whose EQUALIZE ends in INIT or IDLE (a failed check, or a
       START, HALT or rate change in EQUALIZE) moves its phase accumulator
       by half a symbol (64 codes) in that cycle. A master never moves.
     - ``timing_mse_400``, ``timing_mse_200``, ``timing_thp_mse_400``, and
       the bound checker's assertion on the move in every simulation
   * - 36
     - Short cable, weakest pair, raw echo 32 dB over the ADC noise. From a
       cold start no step removes more than about 1/8,847 of the excess per
       symbol, so CANCEL ends near 27 to 30 dB. A CANCEL check set from the
       least-squares bound (say 30 dB) fails every start and retrains
       forever.
     - high
     - The CANCEL check and the phase lengths come from the float twin run
       cold with the exact step rule. ``CANCEL_CHECK.SHIFT`` resets to 7
       (21.1 dB), about 9.5 dB under the worst ratio that twin reaches at
       the end of CANCEL (30.6 dB), and ``CANCEL_LEN`` to 98,304, because
       CANCEL is limited by its rate and a shorter turn loses more than the
       later phases give back. The short cable misses 45 dB even with the
       exact rule (known issue).
     - ``make startup-acceptance``, which prints the exact-rule twin and the
       weighted bound at the end of each phase, every check enabled
   * - 37
     - A bad set triggers ``DIVERGE`` and a retrain. W still holds the last
       start-up's sum, so the first CANCEL step is about 45,000 times under
       the cap and the retrain barely moves the cancellers. A day of TRACK
       grows log2 W by 26 bits, the step rounds to zero and W's adder flags
       an overflow on a healthy link.
     - high
     - Every ``W_p`` is cleared in INIT and left alone by a swap, a freeze
       and the clip hold. It saturates at ``W_CAP`` (reset W = 196,608, a
       little above its 400,000-symbol value), which sets the step's floor
       in a long TRACK, and reaching the cap is no overflow. An update also
       waits for its error average to have taken 2^LEAK samples since INIT,
       because a filling average reads far low and its increments would
       outweigh everything after them.
     - ``step_rule`` (cold start, a sigma change at a phase boundary, a
       retrain that clears W, W at its cap), ``model_steprule``,
       ``top_bad_set_retrain`` and ``top_thp_bad_set_retrain`` at reset
       values
   * - 38
     - A slave whose PAM2 eye is open at EQUALIZE entry takes its first
       loop beat while only the main tap adapts for the gain, so the
       first-precursor hold takes INIT's zero and keeps the eye shut.
     - high
     - In the gain gears the timing loop sees every eye closed, so its open
       count and lock count stay 0 and the hold waits for a whole settling
       count after them. The reset has no gain gear. The float twin showed
       that a main-tap-only gear leaves the long cable's main tap near
       0.13, below both the 0.23 to 0.27 it needs and the old INIT value,
       while an INIT value of 0.25 opens every cable's PAM2 eye, because a
       gain above the need does no harm to PAM2 decisions.
     - ``timing_gain_400``, ``timing_gain_200``, ``ffe_gain_400``,
       ``adapt_gain_400``; ``make startup-acceptance`` for the long cable at
       400 MBd
   * - 39
     - Whole-bit logarithms swing the step by up to four times (2 to 4 dB
       lost), and the scale of the FFE-filtered error differs by four or
       more between cables, so one offset fits one cable only.
     - medium
     - Both logarithms keep two fraction bits (leading one and the two bits
       below it), the regressor is scaled by 8, 7, 6 or 5 eighths for the
       quarter bit, and in EQUALIZE and TRACK the error power is taken less
       twice the logarithm of the FFE main tap.
     - ``step_scaled_dfe``, ``step_scaled_thp``; ``make
       startup-acceptance``, the quarter-bit twin within 1 dB of the exact
       twin on every pair of every case
   * - 40
     - A slave 100 ppm from its partner from reset. Before it locks, its
       transmit clock runs free, so by EQUALIZE the partner's symbols have
       slid 13 symbols past the master's sampling, and holding a frequency
       term across a silent turn turns each ppm of error into 8.4 codes.
       In EQUALIZE the slave's free FFE followed the sliding phase with a
       lag, so its eye was open for only 9,832 of 49,151 decisions and at
       most 1,524 in a row. The settling wait of 4,096 never ended, the loop
       never moved, and both ports failed their EQUALIZE check (slave MSE 19
       to 22, master 127 to 150 level squared) and restarted.
     - high
     - While the settling wait keeps the phase in EQUALIZE, every judged
       decision is acquired. It updates I and T as a taken one does and
       moves P by T alone, without the proportional step. The lag of the
       free FFE biases z in the direction the loop must turn (open eyes
       averaged -1,500 to -6,100 per 4,096 decisions at 100 ppm, against
       -140 to +40 at 0 ppm), so the phase follows the offset about 1,000
       symbols after the gain gears. The slave's eye then opens as it does at
       0 ppm and the wait ends 35,977 beats into EQUALIZE. Its transmit
       follows the master's clock from there, so the turns keep their order
       and no frequency is held across a silent turn. At 100 ppm the MSE near
       the end of EQUALIZE is 0.066 to 0.095 (master) and 0.064 to 0.090
       (slave) level squared. Reset values unchanged. The acquisition has a
       cost that is still open: where the open eyes' average does not point
       to the best phase it moves the phase with no offset at all, by 50
       codes through EQUALIZE on the long cable at 400 MBd, which the
       master's FFE does not follow, and by 385 codes and more from a start
       half a symbol late (known issues).
     - ``top_link_ppm``, ``top_link_ppm_m100``, ``top_link_ppm_200``,
       ``top_link_ppm_m100_200``, ``top_link_thp_ppm``,
       ``top_link_thp_ppm_m100``, ``top_link_thp_ppm_200``,
       ``top_link_thp_ppm_m100_200``, ``timing_settle_400``,
       ``timing_settle_200``, ``model_train`` (timing loop hand figures)
   * - 41
     - THP build, a loop that has lost its line while locked (far end
       turned to -2,500 ppm, or at 2,500 ppm from a loaded set). Its folded
       MSE hovers at ``LOCK_MSE`` (0.27 to 0.30 level squared), and the MSE
       term dropped lock without clearing the lock count, so ``STATUS.LOCK``
       read 1 again 2,488 beats after the loss, and at 2,500 ppm the MSE
       count never reached ``DIV_COUNT``.
     - high
     - An MSE at or above ``LOCK_MSE`` on any selected pair clears the lock
       count as a closed eye does, so lock needs the MSE under the threshold
       for the whole lock wait. Reset values unchanged.
     - ``top_thp_track_lock_loss``, ``top_thp_track_fast_2500_400``,
       ``timing_mse_400``, ``timing_thp_mse_400``, mutant m097, and
       ``top_track_step_after_cancel``, whose lock window now starts once
       the MSE average has forgotten the unequalized EQUALIZE
   * - 42
     - Long TRACK run on the mid cable with raised noise (noise 3,
       ``top_track_drift_long``). About 444 beats after the far end turned
       to -50 ppm one decision landed past the detector gate on one pair.
       The closed eye it left (for that decision and the next) cleared the
       lock count, so ``STATUS.LOCK`` fell on a healthy line while the
       average, the frequency term and the MSE stayed well inside their
       limits. On the DFE build's long cable at 200 MBd
       (``top_track_hold_long_200``) 12 such decisions in 65,536 beats set
       ``LOCK_LOST`` 1,104 beats in and left lock low at 10 of 15 polls.
     - medium
     - In TRACK a closed eye counts against lock only from the third in a
       row (``SEC_TIMING_CLOSED_RUN``), and a single outlier closes exactly
       two. EQUALIZE and EXCHANGE are unchanged. The rule was first taken
       back because a slave from a loaded set whose far end turned to 2,500
       or 5,000 ppm at 200 MBd then passed whole waits without a run of
       three and read ``STATUS.LOCK`` 5,249 beats in, with every pair's MSE
       at 0.32 to 0.36 level squared, under the ``LOCK_MSE`` of 0.5 of that
       time. It holds now because ``LOCK_MSE`` resets to 0.148 level squared
       (row 44), so the MSE term refuses such a spinning loop whatever its
       eyes do. The test clears the sticky ``IRQ_STATUS.LOCK_LOST`` between
       its intervals.
     - ``top_track_drift_long``, ``top_track_hold_long_200``,
       ``timing_outlier_400``, ``timing_outlier_200``,
       ``timing_spin_2500_400``, ``timing_spin_2500_200``,
       ``top_track_fast_2500_200``, ``top_track_fast_5000_200``,
       ``top_track_fast_2500_400``, ``top_track_fast_5000_400``, mutant m098
   * - 43
     - A slave that starts half a symbol late on the mid cable at 400 MBd
       passes EQUALIZE, but the first precursor hold pins the FFE to the
       start phase. The loop moves 6 codes, never locks in TRACK, and 369 to
       658 of 2,048 decisions per pair are wrong. Starts 32 to 56 codes late
       fail the same way.
     - high
     - Partly fixed. With ``FFE_HOLD.DRIFT`` set, the held tap steps toward
       ``FFE_HOLD.RATIO`` times the main tap at every full FFE update while
       the loop is locked, and the loop follows it. Half a symbol late the
       slave then moves 55 codes, locks 158 beats into TRACK and makes no
       wrong decision. The slave's transmit clock moves with it, and the
       master's FFE, in its finest EQUALIZE gears, cannot follow a move of
       44 codes in 11,000 beats (master MSE 2.4 to 2.9 level squared), so
       DRIFT resets to 0 and the late start stays open (known issue).
     - ``ffe_adapt_400``, ``ffe_adapt_200`` (drift against the unit
       reference), ``adapt_unit_400``, ``adapt_unit_thp_400``, the bound
       checker's ``a_hold_drift``, the model's trace check of both late
       slaves; failing (known issues): ``top_link_late_drift``,
       ``top_link_thp_late_drift``
   * - 44
     - DFE build, long cable at 400 MBd: TRACK runs with about 30 % of its
       decisions wrong at an MSE of 0.35 level squared, under both
       ``MSE_DIV_THRESH`` (1) and ``LOCK_MSE`` (0.5), and a master has no
       lock count, so wrong symbols pass silently. A statistic of the folded
       THP error's shape does not help either. At a folded MSE of 0.28 to
       0.30 a healthy line has 29 to 31 % of its errors within a quarter
       level, against 28 % for a loop at 2,500 ppm and 25 % for a lost one.
     - high
     - ``LOCK_MSE`` and ``MSE_DIV_THRESH`` reset to 0x002600 (0.148 level
       squared) in both builds, in the gap between the lines that uncoded
       PAM16 decisions hold (0.092 at most, the long cable at 200 MBd) and
       lost loops, wrong sets and far ends the loop cannot follow (0.27 and
       up). The long cable at 400 MBd is out of reach at reset values. It
       trains, and each TRACK ends by divergence with ``irq``, so software
       lowers the rate. The DFE build cannot hold that line at any setting
       because of error propagation. The THP build holds it once software
       raises both thresholds to 0x004C00, and the PCS's decoder judges the
       link.
     - ``top_thp_track_long_400_reset`` (divergence within ``DIV_COUNT``
       plus 2^(LEAK + 1) beats, no lock), ``top_thp_track_long_400``
       (thresholds raised, twice ``LOCK_LIMIT`` in TRACK, SNR against the
       twin), ``top_track_hold_short_400``, ``top_track_hold_mid_400``,
       ``top_track_hold_long_200``, ``top_thp_track_hold_short_400``,
       ``top_thp_track_hold_mid_400``, ``top_thp_track_long_200`` (no
       divergence, no lock loss),
       ``top_bad_set_retrain``, ``top_thp_bad_set_retrain``,
       ``top_track_lock_loss``, ``top_thp_track_lock_loss``,
       ``top_track_fast_*``, ``top_thp_track_fast_2500_400``;
       ``top_track_long_400`` still expects the DFE build to hold the line
       and fails (known issue)
   * - 45
     - THP build: a slave tracking the mid-cable set takes a phase step of
       +20 codes, past the detector's reach of -14 to +11 codes. Once the
       interference spreads over more than a level, the modulo slicer's
       error no longer depends on the phase, and z on u even pushes the
       phase away from +12 to +18 codes (``python3 -m dv.model.timing_study
       scurve``). The phase settled at 18 to 21 codes with 4,750 of 8,192
       decisions wrong, and with ``MSE_DIV_THRESH`` at 0.297 level squared
       the MSE count did not end TRACK within 12,400 beats, so the line
       stayed lost.
     - high
     - No detector change. A step past the reach is recovered by the
       retrain, which is what the requirements accept for a phase step.
       ``LOCK_MSE`` and ``MSE_DIV_THRESH`` reset to 0.148 level squared in
       both builds, so the lost loop's MSE takes lock down within about
       500 beats and the MSE count ends TRACK with ``DIVERGE`` after
       ``DIV_COUNT`` decisions, well inside the ``LOCK_LIMIT`` bound. With
       ``AUTO_RETRAIN`` set the start-up runs again and reaches TRACK within
       400,000 symbols of the step. The specification gives the reach under
       Phase detector. A term on a linear estimate of the partner's
       precoded value would widen the reach, but it needs a soft recursion
       over the partner's set on every pair and is not in the RTL.
     - ``top_thp_track_phase_step`` (+8 and -8 return by themselves, +20
       by the retrain), ``top_track_phase_step`` for the DFE build, whose
       outer levels keep the sign out to 40 codes; still failing (known
       issue): ``top_thp_track_step_after_cancel``, whose +12-code step in
       the first cycle of EQUALIZE is never taken back and brings no lock
   * - 46
     - A slave half a symbol late, or on the long cable at 400 MBd, takes
       the open PAM2 eyes at a phase whose detector average does not point
       to the best one, and its phase runs away in EQUALIZE (385 codes late
       in the half-symbol run) while the master's FFE, already in its fine
       gears, adapts on the slave's signal. The master fails its check and
       the link never comes up.
     - high
     - Partly fixed. A slave retries its acquisition when the proportional
       path has moved its phase half a symbol since the attempt began, or
       when the attempt reaches ``ACQ_TRY.LIMIT`` decisions without
       settling. The retry clears the receive equalizers, restarts the gears
       and starts half a symbol away. Until the start-up has its acquisition
       turn the retries run inside EQUALIZE, and the master still adapts on
       the slave's signal while they happen. The runaway of a late slave
       comes from the integral term during the settling wait, which the
       move rule leaves out, so only the deadline catches it, and the
       deadline resets to 0 because the mid cable at 400 MBd does not
       settle within 20,480 decisions of today's EQUALIZE. The late start
       stays open (known issue).
     - ``timing_retry_400``, ``timing_retry_200``, ``timing_retry_live_400``,
       ``timing_thp_retry_400``, ``train_retry_400``, ``train_retry_200``,
       the checkers' retry rules, the formal timing task, the model's trace
       check of ``top_link_late`` and ``top_link_thp_late``
   * - 47
     - A slave 100 ppm off whose retry rule judged its whole phase move
       would retry every attempt. The integral term alone turns the phase
       half a symbol in about 5,000 symbols, before the loop settles (about
       12,800), and the link would restart without end.
     - high
     - The move rule sums the proportional steps only (M in `Acquisition
       retries`), and a retry keeps what the integral term turned. The
       frequency is judged by the lock detector on its own.
     - ``timing_retry_400`` and ``timing_retry_live_400`` against the unit
       reference, the checker's ``a_move_sum`` and ``a_move_acquire``,
       ``top_track_step_unaided``, ``top_startup_mid_400``
   * - 48
     - A slave 40 to 56 codes late has an open PAM2 eye, locks on PAM2 and
       passes EQUALIZE, then loses lock or never locks in TRACK. The phase
       moved only after a failed EQUALIZE, so every restart began at the
       same phase.
     - high
     - A TRACK that ends by ``LOCK_LIMIT`` moves a slave's phase by half a
       symbol in the first cycle of INIT or IDLE after it. A retry on the
       PAM2 MSE is not built, because no MSE point was shown to tell these
       phases from every good case.
     - ``timing_retry_400`` (lock moves), ``train_retry_400``,
       ``train_retry_200`` (the flag after the lock count, a swap and a
       START), the checkers' ``a_lock_restart_source``; ``make
       link-sweep`` covers the start offsets over the whole symbol but has
       not been run on them since the settling wait's acquisition
   * - 49
     - The planned acquisition turn, with the slave's lock check at its end,
       would fail the long cable at 400 MBd there instead of letting it
       reach TRACK and end by divergence. In the float runs of
       ``dv/model/turns.py`` no start phase of that line locks: the best
       phase's MMSE SNR, 26.0 to 28.0 dB, leaves the error above the reset
       ``LOCK_MSE``. The same runs put the other lines' worst lock, with one
       retry, at 85,000 to 96,000 symbols, so two attempts need an
       acquisition turn near 131,072 symbols and a deadline near 49,152.
       Three of 240 runs (mid cable at 400 MBd from code 72, long cable at
       200 MBd from codes 56 and 80) did not lock in two attempts, and the
       master's receive phase settles 10 to 30 codes late of the MMSE best,
       up to 4.9 dB below it on the short cable.
     - high
     - Open. The lock check at the end of the acquisition turn needs a rule
       that passes a slave which tracks but whose PAM16 MSE will be out of
       reach, so that the line still trains and software sees the
       divergence, and the master's detector needs a bias toward the MMSE
       phase or a search over it.
     - ``dv/model/turns.py``; planned: the loop-timed start-up and
       ``make link-sweep``
   * - 50
     - Row 25 left out a restart that fires at once. A failed check, a
       divergence, the lock count or a rate change with no swap pending
       also shows INIT in the next cycle without a command, so a ``SWAP``
       or ``ARM`` judged in that cycle was accepted and the swap ran
       beside INIT, or the arm was set into it.
     - high
     - ``init_due`` also rises for such a restart when it goes to INIT.
       The refusal now depends on the phase checks of the same cycle, so
       the path runs from sec_train into sec_csr in one cycle, which only
       the whole-block timing covers.
     - ``train_checks_400``, ``top_swap_restart_check``,
       ``top_thp_swap_restart_check``, ``top_thp_arm_restart_exchange``,
       the checkers' ``a_init_due``, ``a_swap_not_in_init`` and
       ``a_arm_not_in_init``
