Senecio-EC test plan
====================

Every expected value comes from the Python reference model in ``dv/model``,
which is written from ``doc/interface.rst``, or from an independent
reference written in a unit testbench from the same equations. The top-level
testbench records a trace of every port beat and every management write
taken, and the model's checker computes the expected decisions, soft values
and line-driver words from it. Every test has fixed seeds and a cycle
watchdog and runs with assertions on.

The status column says whether a test is in place and whether it runs in
``make test`` or only by name (``make test-<name>``) or through a target of
its own. A failing test is marked as a known issue.

Unit tests
----------

.. list-table::
   :header-rows: 1

   * - Unit
     - What it shows
     - Status
   * - sec_csr
     - random traffic with the full allowance, random bursts and gaps; pending
       read and write limits, allowance, burst length and order, one answer per command; every
       SLAVEERROR case; byte lanes; W1C and irq hold; clip counters; swap
       timing at both rates with racing writes; ``reset_req`` in mid write and
       read burst, a burst begun under the allowance after ``reset_req``;
       reset under traffic; an access in the first cycle after reset;
       mixed read and write throughput (``csr_mixed``); status inputs and
       event timing (``csr_status``); commands judged against accepted
       commands that have not acted yet (``csr_back_to_back``); CAPTURE,
       SWAP and START judged in every cycle from an accepted CAPTURE through
       the cycles after its snapshot ends (``csr_capture_cycles``)
     - in place
   * - sec_ingress, sec_txhist
     - trim, rounding, saturation and clip; bulk delay with skew at both
       rates; cadence errors; latency; canceller symbol alignment, quiet,
       ``m_txdac`` latency, regressor reads; the history at the sizes of its
       THP layout (one alignment bit, lags 0 to 15) in both builds
       (``front_txhist_layout``, ``thp_precoder_layout_400``,
       ``thp_precoder_layout_200``)
     - in place
   * - sec_cancel_chain
     - exact chain output and latency at both rates, coefficient read-back
       and lane masks, group read and write, the wavefront exchange around M
     - in place
   * - sec_ffe, sec_fext
     - residual, FFE output and latency, in-place update, updates marked for
       the main tap alone, first precursor
       hold, swap index, the rounded and saturated 8-bit copy of every tap
       at shifts 0 to 15, INIT at a programmed main tap; FEXT tables and tail
       alignment, swap of each lag
     - in place
   * - sec_slicer
     - the DFE loop against the reference at both rates, PAM2 and PAM16,
       saturation flags, the swap at M, the update path, a rate change in
       running traffic each way
     - in place
   * - sec_adapt
     - every group write, FFE and DFE enable, shift and init pulse against a
       reference at both rates and three sizes and in the THP build; every
       freeze source, clip bursts, the snapshot hold, the first precursor
       hold, INIT in mid-run; with ``GAIN_GEARS`` changed now and then, the
       FFE update marked for the main tap and no DFE or FEXT update in the
       gain gears (``adapt_gain_400``, ``adapt_gain_thp_200``); the filtered
       error decaying and the plain error growing with FFE taps 0.6, 1, 0.6
     - in place
   * - sec_train
     - phase order for master and slave, QUIET turn, CANCEL ratio check,
       MSE checks, divergence, the slave's lock count against
       ``LOCK_LIMIT`` (cleared by lock and by ``MASTER``, off at 0, a lowered
       limit), rate change forcing a retrain, a retrain
       deferred by a swap, every monitor and SNR value each cycle, residuals
       below the floor of an average without fraction bits; a slave's
       acquisition retries restarting the EQUALIZE gears but not its length,
       held while a swap runs, a restart is wanted or the state changes, and
       the half-symbol move flagged in the first cycle of INIT or IDLE after
       a TRACK ended by the lock count (``train_retry_400``,
       ``train_retry_200``)
     - in place
   * - sec_timing
     - detector, loop filter and lock against a reference; lock under a
       100 ppm offset and phase steps in a closed loop; saturation and wraps;
       no lock while the phase turns at 1,500 and 2,000 ppm, following or
       slipping; the lock wait restarted from the first cycle after reset;
       with the live first-precursor hold, the phase kept in EQUALIZE for
       4,096 open eyes in a row, a closed eye restarting that wait, and lock
       at 100 ppm within 16,096 symbols (``timing_settle_400``,
       ``timing_settle_200``); the gain gears of EQUALIZE keeping every eye
       closed on clean PAM2, so the wait starts after them, with
       ``GAIN_GEARS`` also raised and lowered inside the phase
       (``timing_gain_400``, ``timing_gain_200``); in TRACK, runs of one or
       two closed eyes keeping lock and its wait, and the third closed eye
       in a row restarting the wait (``timing_outlier_400``,
       ``timing_outlier_200``); acquisition retries on the proportional
       move and on the ``ACQ_TRY.LIMIT`` deadline, held back by the
       sequencer, never in master mode or TRACK, the retry count saturating
       and cleared by INIT, and the half-symbol move after a TRACK ended by
       the lock count, in both builds and with the live first-precursor
       hold (``timing_retry_400``, ``timing_retry_200``,
       ``timing_retry_live_400``, ``timing_thp_retry_400``)
     - in place
   * - sec_diag
     - capture with the hold, packet format, every ``empty`` value, wrap,
       readyLatency 1 and readyAllowance 2 under every ready pattern, reset
       in mid-packet
     - in place
   * - sec_thp (THP build)
     - precoder with wraps at peak amplitude, swaps at one symbol, INIT and
       reset from unknown state, gaps at 400 MBd and double beats at 200 MBd
       (``thp_precoder_gap_400``, ``thp_precoder_double_200``), a shadow
       write in the cycle before each swap mark, which the swap takes
       (``thp_precoder_swap_write_400``, ``thp_precoder_swap_write_200``);
       modulo slicer at every fold boundary; FEXT on unfolded decisions
     - in place

   * - dithered steps
     - the step at the finest shift (30) with the smallest regressor in each
       build (level 1, precoded value 2^-5, the smallest residual), summed
       over one dither period, within 2 LSB of the exact total, where the
       truncated step would miss it (``step_finest_dfe``, ``step_finest_thp``);
       the scaled steps of one canceller group at every shift and mantissa
       against the step formula with the updater's own dither word
       (``step_scaled_dfe``, ``step_scaled_thp``); the step rule of one
       victim pair against the specification's rule from a cold start,
       through a change of error source at a phase boundary and a retrain,
       with the weight at its cap, the table cap and stopped shifts
       (``step_rule``)
     - in place
   * - training feedback filter (THP build)
     - first-tap choice of two candidates, PAM2 decisions without a fold,
       updates with their dither word, the frozen set and its window, INIT
       (``thp_train_fb_400``, ``thp_train_fb_200``), the dithered shifts of
       the class 4 gears (``thp_train_fb_gears_400``); EXCHANGE length, TRACK
       entry only with both arms set, restart otherwise (``train_exchange_400``,
       ``train_exchange_200``); ARM refused outside EXCHANGE and in the DFE
       build, the locked shadow precoder window, the swap at TRACK entry and
       its cancellation by INIT (``csr_arm``, ``csr_thp_arm``)
     - in place
   * - rebuilt partner sequence (THP build)
     - the recursion on the long cable's partner set gives the partner's v
       back, then sets with peak and large first taps, set words changing
       under running decisions, TRACK left and entered, a reset in mid-run,
       32 u outside TRACK, both rates (``thp_rebuild_400``,
       ``thp_rebuild_200``), gaps at 400 MBd and double decisions at 200 MBd
       (``thp_rebuild_gap_400``, ``thp_rebuild_double_200``); the FEXT left by the least-squares set on the
       rebuilt operand within 0.5 dB of the floating-point twin on the long
       cable at 400 MBd, and more than 10 dB below a FEXT that drops lags 2
       and 3 (``thp_rebuild_residual``)
     - in place
   * - refusals and lock
     - a ``CTRL`` write changing RATE around a swap refused with nothing
       changed (``csr_rate_swap``); no lock at 2,500 and 5,000 ppm at both
       rates (``timing_spin_2500_*``, ``timing_spin_5000_*``); a closed eye
       restarting the lock wait, in TRACK only from the third in a row; the first precursor kept at its own value
       from the loop's first decision, which with the reset ``FFE_HOLD``
       comes once the eye has been open for 4,096 decisions in a row
     - in place

Each unit testbench registers its tests under the names below. Names ending
in ``_400`` or ``_200`` give the rate, and ``_lint`` runs Verilator
``-Wall`` on the unit alone (``timing_lint`` runs slang as well).

.. list-table::
   :header-rows: 1

   * - Unit
     - Tests
   * - sec_csr
     - csr_lint, csr_random, csr_errors, csr_lanes, csr_irq, csr_clip,
       csr_swap, csr_swap_race, csr_reset_req, csr_reset, csr_map,
       csr_order, csr_mixed, csr_pending_writes, csr_status, csr_back_to_back, csr_rate_swap,
       csr_arm, csr_capture_cycles, and in the THP build csr_thp_map,
       csr_thp_random, csr_thp_swap, csr_thp_arm
   * - sec_ingress, sec_txhist
     - front_ingress, front_txhist, front_txhist_full, front_txhist_layout
   * - sec_cancel_chain
     - chain_echo_small, chain_echo_product_reg, chain_echo_thp,
       chain_next_small, chain_next_long_span, chain_echo_full
   * - sec_ffe, sec_fext
     - ffe_lint, ffe_datapath_{400,200}, ffe_adapt_{400,200},
       ffe_small_400, ffe_live_read_400, ffe_gain_400, ffe_gain_small_200,
       fext_datapath_{400,200},
       fext_group_{400,200}, fext_small_200
   * - sec_slicer
     - slicer_lint, slicer_ref, slicer_pam16_{400,200},
       slicer_pam2_{400,200}, slicer_full_{400,200}, slicer_reset_{400,200},
       slicer_restart_{400,200}, slicer_race_400, slicer_init_{400,200},
       slicer_rate_400_200, slicer_rate_200_400,
       slicer_small_pam16_{400,200}
   * - sec_adapt
     - adapt_lint, adapt_unit_{400,200}, adapt_unit_tiny_{400,200},
       adapt_unit_full_400, adapt_unit_thp_{400,200},
       adapt_filtered_{400,200}, adapt_plain_400, adapt_gain_400,
       adapt_gain_thp_200, step_finest_dfe, step_finest_thp,
       step_scaled_dfe, step_scaled_thp, step_rule
   * - sec_train
     - train_lint, train_unit_{400,200}, train_roles_{400,200},
       train_checks_{400,200}, train_diverge_{400,200},
       train_rate_{400,200}, train_swap_{400,200}, train_corner_{400,200},
       train_reset_{400,200}, train_floor_{400,200}, train_retry_{400,200},
       train_small_unit_400, train_exchange_{400,200}
   * - sec_timing
     - timing_lint, timing_ref, timing_unit_{400,200}, timing_lock_{400,200},
       timing_sat_{400,200}, timing_modes_{400,200},
       timing_integral_{400,200}, timing_restart_{400,200},
       timing_mse_{400,200} (lock held off by the MSE term, the half-symbol
       move after EQUALIZE), timing_gain_{400,200},
       timing_retry_{400,200}, timing_retry_live_400,
       timing_outlier_{400,200}, timing_thp_unit_{400,200},
       timing_thp_sat_400, timing_thp_mse_400, timing_thp_retry_400,
       timing_drift_{400,200}, timing_settle_{400,200},
       timing_step_{400,200}, timing_acquire_{400,200}, timing_spin_{400,200},
       timing_slip_400, timing_spin_2500_{400,200},
       timing_spin_5000_{400,200}, timing_x_{400,200} (from unknown state in
       Icarus)
   * - sec_diag
     - diag_lint, diag_unit_{400,200}, diag_reset_{400,200},
       diag_full_{400,200}, diag_gap_{400,200} (gaps in the stream and
       silence after reset around the command)
   * - sec_thp and the THP build's slicer and FEXT
     - thp_lint, thp_ref, thp_precoder_random_{400,200},
       thp_precoder_peak_{400,200}, thp_precoder_gap_400,
       thp_precoder_double_200, thp_precoder_swap_write_{400,200},
       thp_precoder_full_400,
       thp_precoder_layout_{400,200}, thp_precoder_x_{400,200},
       thp_modulo_{400,200}, thp_modulo_pam2_{400,200}, thp_fext_{400,200},
       thp_fext_small_200, thp_train_fb_{400,200}, thp_train_fb_gears_400,
       thp_rebuild_{400,200}, thp_rebuild_gap_400, thp_rebuild_double_200,
       thp_rebuild_residual, and thp_fext_wired_{400,200} and
       thp_fext_wired_update_{400,200}, which run the rebuild into sec_fext
       as the top wires it, against the reference, with lag 4 rewritten
       through the group port in the update cases
   * - register header
     - regs_header, which compiles ``sw/sec_regs.h`` and checks it against
       ``rtl/sec_defs.vh`` and the register tables of the specification

The reference model checks itself with the ``model_*`` tests (model_units,
model_float, model_checker, model_regs, model_cases, model_speed,
model_train, model_adapt, model_filtered, model_twin, model_steprule, and
model_mmse_<cable>_<rate> and model_startup_<cable>_<rate> for each of the
three cables at 400 and 200 MBd), which ``dv/model/README.rst`` describes
one by one. The MMSE and start-up cases also have rows under Top-level
tests.

Top-level tests
---------------

.. list-table::
   :header-rows: 1

   * - Test
     - What it shows
     - Status
   * - top_frozen_{short,mid,long}_{400,200}, top_frozen_mid_400_full
     - frozen sets over MM, random PAM16 through each cable, decisions,
       soft values and ``m_txdac`` exactly as the model, both rates
     - in place
   * - top_impulse_400, top_impulse_200, top_impulse_400_full
     - latency identical in every run and equal to 12 cycles plus 8 symbols
       on the deskewed symbol, with skewed bulk delays that put the latest
       pair on each of the four pairs (one pattern at full size) and MM
       bursts running. No snapshot runs, so the backpressure of the
       diagnostics sink meets no packet here
     - in place
   * - top_swap_400, top_swap_200
     - a receive swap in mid-traffic, every decision around M as the model
     - in place
   * - top_reset_mid, top_reset_req
     - reset alone in mid-traffic, ``reset_req`` in mid-burst followed by
       reset, and a command issued as each reset ends. ``top_reset_mid``
       checks that its command is taken in the first cycle after reset
     - in place
   * - top_random_init
     - a run from random initial state matches the model from ``SEC_FLUSH``
     - in place
   * - top_random_init_irq, top_thp_random_init_irq, each also with
       ``_seed2`` and ``_seed3``
     - random power-up state at three seeds in each build, every interrupt
       cause enabled before the first beat and a set that saturates nothing:
       ``IRQ_STATUS`` and ``IRQ_ENABLE`` read 0 after reset, ``IRQ_STATUS``
       stays 0 through and past ``SEC_FLUSH``, ``irq`` rises only for
       ``SWAP_DONE``, and the trace matches the model
     - in place
   * - top_regs
     - every register's reset value and access type
     - in place
   * - top_adapt_400, top_adapt_200, top_adapt_400_full
     - adaptation from a loaded set in TRACK, both rates and full size:
       decisions, soft values, ``train_state`` and the live window read back
       after ``CTRL.FREEZE`` exactly as the model
     - in place
   * - top_filtered_error, top_clip_adapt, top_clip_swap,
       top_swap_adapt_400, top_swap_adapt_200
     - the filtered-error case, a clip burst freezing and resuming
       adaptation, a clip burst during a swap, and a receive swap while
       adapting with the wavefront assertion bound, all against the model
     - in place
   * - top_ffe_init, top_filt_shift
     - ``FFE_INIT`` and ``FILT_CFG`` reset values; INIT writing a programmed
       main tap, with writes landing on both sides of cycle I + 4; echo
       adaptation at ``FILT_CFG.SHIFT`` 4, 7 and 10 with FFE copies that
       round both ways and saturate
     - in place
   * - top_monitor_floor, top_mse_read
     - a CANCEL check decided by residual power below 2^LEAK LSBs, which
       only the fraction bits of the averages see; MSE and SNR read with the
       line idle, exactly as ``M >>> 8``
     - in place
   * - top_train_short
     - start-up from reset at reduced size with short phases, master and
       slave, the partner following the timeline, checked against the model
     - in place
   * - top_startup_mid_400, model_startup_<cable>_<rate>
     - slave start-up from reset values on the mid cable at reduced size
       checked against the model, locked in TRACK with at most 1 % symbol
       errors over the last 8,000 decisions; the six start-ups (three cables, both rates) of the model
       and its twin over 400,000 symbols with cancellation 45 dB below raw
       echo and SNR within 0.5 dB of the twin, one test per case
     - in place; model_startup_long_400 failing on its decisions (known
       issue)
   * - model_mmse_<cable>_<rate>
     - the MMSE set of each cable and rate, frozen, through the
       bit-accurate model for 8,000 symbols, measuring an SNR within 1 dB of
       the solver's prediction, which must be above 25 dB
     - in place; model_mmse_long_400 failing (known issue)
   * - top_track_ppm, top_track_phase_step, top_track_drift_long
     - 100 ppm offset in slave mode, phase steps of 8 and 20 codes while
       converged, a long noisy run with drift in which the FFE peak stays on
       its main tap
     - in place
   * - top_track_step_after_cancel
     - the slave's own start-up with a phase step right after echo
       convergence, lock and error-free decisions in TRACK
     - in place
   * - top_link
     - two ports, master and slave, on one cable, each training unaided to
       TRACK, decisions against the other port's symbols
     - in place
   * - top_irq_events, top_irq_overflow, top_irq_timing
     - every ``IRQ_STATUS`` source raised by its own event, the ``irq`` pin
       following ``IRQ_ENABLE``, write-one-to-clear
     - in place
   * - top_counters
     - MSE, SNR and clip counters against the model, saturation and clear
     - in place
   * - top_bad_set_retrain, top_rate_change_short,
       top_rate_change_short_abrupt
     - a bad set swapped in raises divergence and retrains; with 4,096-beat
       phases a rate change forces a retrain after the running wavefront,
       with the stream stopped and running, to 200 MBd and back. Every
       ``MSE_p`` after the retrain stays below the float twin's value on the
       same schedule plus 0.5 dB (``python3 -m dv.model.retrain_bound``).
       The short EQUALIZE of the rate changes never opens its eye, so their
       bound only shows that the retrain ran
     - in place
   * - top_rate_change_retrain, top_thp_rate_change_retrain
     - a slave on the mid cable starts up from reset at 400 MBd with only the
       alignment written, locks in TRACK, and has ``CTRL.RATE`` set to
       200 MBd with the stream stopped around the write. The testbench's far
       end changes rate with it and restarts its timeline, and in the THP
       build the testbench carries the sets across EXCHANGE as software. At
       both rates the port must reach TRACK with the slave locked within
       400,000 symbols of the start, with every phase at its reset length,
       then keep lock with at most 1 % symbol errors per pair over the next
       2,048 beats. The rate change raises ``retrain_req`` once and neither
       ``TRAIN_FAIL`` nor ``DIVERGE``. We run a slave so that the timing
       loop must acquire again at the new rate
     - in place
   * - top_thp_frozen_{short,mid,long}_{400,200},
       top_thp_frozen_mid_400_full, top_thp_impulse_400, top_thp_impulse_200
     - THP build with the partner precoding, three cables, both rates, one
       case at full size, and the latency with skew and MM bursts
     - in place
   * - top_thp_wrap, top_thp_random_init, top_thp_swap_precoder,
       top_thp_fext_wrap
     - a precoder wrap at peak amplitude without overflow, start-up from
       random storage, precoder-only swaps while tracking, FEXT on wrapping
       aggressors through the unfolded decisions
     - in place
   * - top_thp_precoder_gap_400, top_thp_precoder_double_200
     - the cable's precoder set live, gaps of one to three cycles in both
       streams at 400 MBd, and beats in two cycles in a row at 200 MBd:
       every ``m_txdac`` word follows the precoder recursion over beats
     - in place
   * - top_thp_armed_swap_meet
     - THP build at 64 echo and 32 NEXT taps, 400 MBd, single commands
       taken in each cycle from T0(L) - 4 to T0(L) + 2 around the armed
       precoder swap: FFE shadow writes judged up to T0(L) answer OKAY and
       are written, later ones SLAVEERROR and are not written, a
       ``CAPTURE`` in T0(L) - 4, - 2 or 0 answers OKAY, no assertion fires,
       and responses, reads, packets and outputs follow the model
     - in place
   * - top_thp_write_before_late_arm_400, top_thp_write_before_late_arm_200
     - in an EXCHANGE with ``PARTNER_ARMED`` set, a shadow precoder write
       taken in T0(L) - 2 and ``ARM`` in T0(L) - 1, both answered OKAY.
       After the armed swap the written word must be live (the swap took
       it) or in the shadow bank (written after the exchange), both banks
       otherwise as the set and the cleared precoder, the line-driver words
       as the model, and no assertion firing
     - in place
   * - top_thp_tfb_dither
     - master start-up to EXCHANGE with short phases and the EQUALIZE shifts
       of class 4 at 18 to 27, around P = 20, so the training feedback
       updates use their dither words: decisions, soft values and the set
       read from the live window exactly as the model
     - in place
   * - top_thp_startup_mid_400
     - master start-up from reset on the mid cable at 400 MBd with the
       reset phase lengths, gears and step table. In EXCHANGE the testbench reads the training feedback set,
       loads it into the partner model's precoder, writes the cable's
       partner set into our shadow precoder, arms and sets
       ``LINK.PARTNER_ARMED``, and TRACK must follow with the armed swap and
       under 1 % symbol errors
     - in place
   * - top_thp_fext_track, top_thp_fext_track_long
     - the start-up of ``top_thp_startup_mid_400`` followed by 16,000 beats
       of TRACK in which FEXT adapts on the partner sequence that we rebuild
       with our own training feedback set, which the partner model precodes
       with. On the mid cable that set has a first tap of 0.28 to 0.31 and
       about 9 % of the aggressor decisions in TRACK wrap. The long cable,
       whose own partner set has a first tap of about 1.4, is the case the
       rebuild is for. Besides the trace check, the FEXT residual in TRACK is
       compared with the floating-point twin (``dv.model.fext_track``)
       against the bound given below
     - in place; top_thp_fext_track_long failing (known issue)
   * - top_thp_reset_req, top_thp_reset_mid, top_thp_diag_capture_400,
       top_thp_impulse_diag_400, top_thp_impulse_diag_200,
       top_thp_irq_events, top_thp_irq_timing
     - the DFE-build tests of the same names without ``thp_``, run on the
       THP build so its reset, ``reset_req``, ``irq``, diagnostics stream and
       ``retrain_req`` ports and its timing overflow move as well. The
       latency is measured again with snapshots sent beside the impulses.
       The interrupt runs take the testbench as the software of both ends
       in EXCHANGE as above, and the timing run checks
       ``IRQ_STATUS.SET_READY``
     - in place
   * - top_thp_track_ppm, top_thp_clip_adapt,
       top_thp_clip_swap, top_thp_bad_set_retrain, top_thp_counters,
       top_thp_irq_overflow, top_thp_track_fast_2500_400
     - the DFE-build tests without ``thp_`` on the THP build, each with its
       own checks and the trace exact against the model. Where the DFE test
       swaps in the cable's set in TRACK, the THP test first lets the armed
       precoder swap of TRACK entry end, then swaps in the cable's THP
       receive set and loads the cable's partner set into the partner
       model's precoder. The retrain after the bad set passes EXCHANGE with
       the testbench as software, with every start-up and divergence
       register at its reset value, so the THP build's reset
       ``MSE_DIV_THRESH`` of 0.148 level squared must end TRACK on the
       wrong set's folded error of about 1/3. Every ``MSE_p`` after that
       retrain must stay below the float THP twin's value at the same point
       plus 0.5 dB (``python3 -m dv.model.retrain_bound``), where the twin
       passes EXCHANGE in two runs as the full-size acceptance does. The
       far end at 2,500 ppm
       must end TRACK with lock never read, although the folded error keeps
       every eye open. Before the slave's detector pairs are selected after
       a loaded set, the testbench waits for every ``MSE_p`` to fall below
       ``LOCK_MSE``.
       The modulo slicer takes up to two periods of 32 levels off z, so
       ``top_thp_counters`` saturates MSE with samples of 300 on the identity
       set, where z is 300. ``top_thp_irq_overflow`` raises ``OVF_SLICER``
       with one sample of 500 on the identity set, and ``OVF_THP`` with the
       training feedback filter at shift 0 in EQUALIZE in place of the DFE
       update
     - in place
   * - top_thp_track_phase_step
     - a THP slave tracking the mid-cable set takes steps of +8 and -8
       codes, which lie within the detector's reach and must come back
       within 2 codes with no symbol errors after lock, as in the DFE build.
       A lock that has not fallen within 4 x 2^LEAK beats of such a step
       counts as held, and it must then stay up over the next 4,096 beats.
       A step of +20 codes lies past the reach, so ``STATUS.LOCK`` must fall
       with ``LOCK_LOST`` within 4 x 2^LEAK beats of the step (4,096 at the
       reset ``MSE_CFG.LEAK`` of 10) and not return in TRACK. TRACK must
       then end with ``DIVERGE`` within ``LOCK_LIMIT`` beats (36,864 beats
       from the step at reset values), by the lock count or the earlier MSE
       count. The testbench takes the partner along and acts as the
       software of both ends in EXCHANGE. The retrain, at reset values
       except ``FFE_HOLD``, which keeps the value written from the set so
       that the hold starts near the set's first precursor, must reach
       TRACK within 400,000 symbols of the step, lock must read 1
       within ``SEC_TIMING_LOCK_WAIT`` plus 4 x 2^LEAK beats of TRACK entry,
       and the 2,048 locked beats that follow must have at most 1 % symbol
       errors on each pair. The trace is exact against the model throughout
     - in place
   * - top_thp_track_step_after_cancel, top_thp_track_ppm_lock,
       top_thp_track_ppm_200
     - the DFE-build tests without ``thp_`` on the THP build, judged as
       they are, on the mid-cable THP receive set and partner set. The
       phase step of 12 codes comes in the first cycle of EQUALIZE, the
       start-up then passes EXCHANGE with the testbench as software, and the
       set comes in once the armed precoder swap has ended. The fresh
       acquisitions at 100 ppm run at 400 and 200 MBd
     - in place; top_thp_track_step_after_cancel failing (known issue)
   * - top_diag_capture_{400,200}, top_impulse_diag_{400,200}
     - snapshots of every pair, first tap, count and ``empty`` value under
       random ready, SLAVEERROR between captures and swaps, and the latency
       with captures running beside MM bursts, both rates
     - in place
   * - top_diag_capture_reset
     - snapshots whose capture acts while the line is quiet after a
       one-cycle ``reset``, the first beat 6 to 30 cycles after the capture
       or 12 to 20 cycles before it, FIRST mod 8 of 0 to 5 and 7, DFE build
       at 64 echo taps: j0 by the rule, packets exact against the model
     - in place
   * - top_diag_capture_gap
     - snapshots around gaps of 2 to 21 cycles in CANCEL at 400 MBd, the
       capture acting in the gap or up to 15 cycles after the last beat
       before it, j0 on each of the first four reads after a gap and before
       it: j0 by the rule, no assertion firing, the trace against the model
     - in place
   * - top_diag_reflections_full
     - every modeled reflection of the mid cable within one tap of the
       estimate from the channel model, from echo taps the block adapted
     - in place
   * - top_capture_back_to_back
     - ``CAPTURE`` after ``CAPTURE`` one to three cycles apart, ``SWAP``
       right after ``CAPTURE`` and ``START``, ``CAPTURE`` and ``SWAP`` after
       ``SWAP``, a ``START`` waiting for a swap; responses, packets and swaps
       against the rule and the model
     - in place

   * - top_link (mid cable, 400 MBd), top_link_mid_200,
       top_link_{short,long}_{400,200}
     - two ports from reset values with only role and rate written, both
       reaching TRACK, the slave locked in TRACK and never losing lock over
       8,192 beats, and at most 1 % symbol errors on each pair over the
       last 2,048 beats, checked against the model;
       ``top_link_mid_400_full`` is the same at full size and runs outside
       ``make test``. The front end of the two-port testbench has the round
       trip of ``SEC_ALIGN_OFFSET`` symbols that ``DELAY_p.ALIGN`` fits at
       its reset value, at both rates
     - in place; the long cable at 400 MBd failing (known issue);
       top_link_short_200 runs by name and in ``make link-sweep``, outside
       ``make test``
   * - top_link_trip_worst, top_link_trip_between
     - ``top_link_short_400`` with the cable's round trip a fraction of a
       symbol longer than whole symbols (``+round_trip_codes``), chosen so
       that the master samples the slave's symbols at the MMSE solver's
       worst phase of the short cable at 400 MBd (28.1 dB at phase 59,
       against 37.5 dB at phase 125) and about halfway between in SNR. Each run
       prints the master's sampling phase and the MMSE SNR there
       (``dv/tb/link_phase_snr.py``) and fails if that SNR is more than
       0.5 dB from the worst, or from the mean in dB of the worst and the
       best. The bounds are those of ``top_link``
     - top_link_trip_between in place, run by name outside ``make test``;
       top_link_trip_worst failing: the master has no receive phase of its
       own, and its MSE count ends TRACK (known issue)
   * - top_link_thp (mid cable, 400 MBd), top_link_thp_mid_200,
       top_link_thp_{short,long}_{400,200}
     - THP build, two ports from reset values with only role and rate
       written, the testbench acting as the software of each port: on
       ``SET_READY`` it reads the set at ``0xD80``, writes it into the other
       port's shadow precoder window, arms that port with ``CMD.ARM`` and
       reports the arm with ``LINK.PARTNER_ARMED``. Both ports leave
       EXCHANGE in the same cycle, one after its last beat and after
       ``EXCHANGE_LEN`` beats, enter TRACK with no ``retrain_req``, hold the
       partner's set in the live precoder with ``SWAP_DONE`` set, and make
       at most 1 % symbol errors on each pair in TRACK, as in ``top_link``.
       Both ports' traces are replayed through the model
     - in place; the long cable at 400 MBd failing (known issue);
       top_link_thp_mid_200, top_link_thp_short_400, top_link_thp_long_200
       and top_link_thp_short_200 run by name and in ``make link-sweep``,
       outside ``make test``
   * - top_link_thp_late_arm
     - THP build, the slave's swap armed only after EXCHANGE: ``ARM``
       answered SLAVEERROR, both ports restart at the same symbol with
       ``retrain_req`` and ``TRAIN_FAIL``, nothing stays armed, the live
       precoder is cleared, and the second start-up reaches TRACK clean.
       Both ports' traces are replayed through the model
     - in place
   * - top_link_thp_early, top_link_early
     - as ``top_link_thp`` and ``top_link``, but the slave starts sampling 33
       codes earlier, where the restart tests' second start-up begins. Both
       ports must reach TRACK clean
     - in place; top_link_thp_early runs by name, outside ``make test``
   * - top_link_late, top_link_thp_late, top_link_late_drift,
       top_link_thp_late_drift, top_link_early_200
     - ``top_link`` and ``top_link_thp`` with the slave starting half a
       symbol late (``+slave_offset=64``), where a restart is allowed within
       400,000 beats (``+startup_limit=400000``), the ``_drift`` runs with
       the slave's ``FFE_HOLD.DRIFT`` set as well, and ``top_link_mid_200``
       with it starting 33 codes earlier than usual
       (``+slave_offset=-23``). Both ports must reach TRACK clean, as in
       ``top_link``
     - top_link_early_200 in place, run by name and in ``make link-sweep``
       outside ``make test``; top_link_late, top_link_thp_late,
       top_link_late_drift and top_link_thp_late_drift failing: the slave's
       phase runs away in EQUALIZE (known issue)
   * - top_link_ppm, top_link_ppm_m100, top_link_ppm_200,
       top_link_ppm_m100_200, top_link_thp_ppm, top_link_thp_ppm_m100,
       top_link_thp_ppm_200, top_link_thp_ppm_m100_200
     - ``top_link``, ``top_link_mid_200``, ``top_link_thp`` and
       ``top_link_thp_mid_200`` with the slave's clock 100 ppm slow
       (``+ppm=100``) or fast (``+ppm=-100``) against the master's from
       reset. Both ports run from one simulation clock, and each side
       samples the other's timeline at a phase that drifts at the offset
       for the whole run. The line's flight time covers twice the drift of
       the longest run, so the far end has always sent what is sampled.
       The bounds are those of ``top_link`` and ``top_link_thp``
     - in place; top_link_ppm_m100_200, top_link_thp_ppm_m100,
       top_link_thp_ppm_200 and top_link_thp_ppm_m100_200 run by name,
       outside ``make test``
   * - ``make link-sweep`` (outside ``make test``)
     - the slave's start offset from -56 to 64 codes in steps of 8 at a
       whole-symbol round trip, and the round trip's fraction from 0 to 112
       codes in steps of 16 at offset 0, DFE and THP builds, the three
       cables at 400 and 200 MBd, each case run with the checks of
       ``top_link`` or ``top_link_thp`` (``SWEEP_PRODUCT=1`` runs every
       offset at every fraction). One line per case gives the beat each
       port reached TRACK, the slave's lock beat, the worst pair's symbol
       errors at each port, the movement of ``phase_code``, the master's
       sampling phase with the MMSE SNR there, the link restarts, and the
       model's verdict on both traces, and any failing case fails the
       target
     - in place (known issue). The start offsets were swept at 400 MBd on
       the mid cable only, 14 of the 16 in each build, with the settling
       rule but before its acquisition, and have not been swept since. The
       DFE build failed from 32 codes early and 32 codes late, the THP
       build from 40 codes early and 40 codes late. The round trips fail
       at 400 MBd in the DFE build at 64 and 80 codes on the short cable
       and 48 to 80 codes on the mid cable, where the master samples at
       phases 48 to 80, and in the THP build at 64 codes on the short
       cable
   * - top_link_thp_retrain_armed, top_link_thp_rate_armed
     - THP build, both swaps armed in EXCHANGE (shadow precoder writes
       refused), then a ``START`` to both ports, or a ``CTRL.RATE`` change
       from 400 to 200 MBd with the line stopped while it is written. Both
       restart in the same cycle (with ``retrain_req`` for the rate change
       only), the armed swaps are cancelled with no ``SWAP_DONE``, and the
       second start-up reaches TRACK clean. Both ports' traces are
       replayed through the model
     - in place
   * - top_link_alone, top_link_thp_alone
     - both builds, mid cable at 400 MBd. After a clean start-up the
       slave, and after a second one the master, gets ``MSE_DIV_THRESH`` 0,
       so its MSE count ends TRACK with ``retrain_req`` and ``DIVERGE``
       while the partner stays in TRACK. The testbench's PCS takes the
       partner along with a ``CMD.START``, and the partner must show INIT
       exactly five cycles after the requester, with no ``retrain_req`` and
       no event bit of its own. Both ports must then reach TRACK within the
       start-up bound counted from the restart (the THP build leaving
       EXCHANGE five cycles apart with the partner's set live), the slave
       must lock, and each pair may make at most 1 % symbol errors over the
       last 2,048 beats, as in ``top_link``. Both ports' traces are
       replayed through the model
     - in place
   * - top_track_step_unaided
     - ``FFE_HOLD`` at its reset value, a phase step at the start of
       EQUALIZE, lock and clean decisions in TRACK
     - in place
   * - top_track_fast_{2500,5000}_{400,200}
     - far ends faster than the loop can follow, divergence registers at
       reset: ``STATUS.LOCK`` never read 1 again once it has fallen, and
       TRACK left for IDLE with ``DIVERGE`` within ``LOCK_LIMIT`` plus
       8,192 beats of the offset, by the MSE count or the lock count
     - in place
   * - top_track_ppm_lock, top_track_ppm_200
     - a fresh acquisition at 100 ppm in TRACK and its lock time
     - in place
   * - top_retry_dfe_dither
     - a slave on the mid cable at 400 MBd with 4,096-beat phases, the DFE
       shift of EQUALIZE gear 0 at 22, where its updates are dithered, and
       ``ACQ_TRY.LIMIT`` at 400, so that acquisition retries are taken
       while the DFE adapts. At least one retry must be taken. The live DFE
       window is read every 48 beats of EQUALIZE and again after
       ``CTRL.FREEZE``, and the reads and decisions must match the model
     - in place; failing (known issue)
   * - top_cadence_steady_400, top_cadence_steady_200
     - off-cadence beats on a trained line in TRACK raise ``CADENCE_ERR``
       and ``irq``, and from ``SEC_FLUSH`` beats after the cadence is regular
       again the decisions match the model with at most 1 % symbol errors
       over 1,200 beats, as before the fault
     - in place
   * - top_capture_busy
     - ``CAPTURE`` during a snapshot answered SLAVEERROR, one packet sent
     - in place
   * - top_swap_rate_full
     - a rate change during or just before a swap refused with ``CTRL``
       unchanged, a write keeping RATE taken, full size
     - in place
   * - top_swap_after_reset, top_swap_restart_fire
     - ``SWAP`` in the first cycle after reset with ``AUTO_START`` set, and in
       the cycle a restart that waited for a swap fires, both refused
     - in place
   * - top_swap_restart_check, top_thp_swap_restart_check
     - master at 400 MBd with ``AUTO_RETRAIN`` set and 300-beat phases. A
       CANCEL check (``SHIFT`` 31), then an EQUALIZE check
       (``MSE_EQ_THRESH`` 0), fails and restarts at once, and in each round
       a ``SWAP`` is taken in one cycle from T0(L) - 2 to T0(L) + 2 with a
       shadow write in the cycle after it. A ``SWAP`` before T0(L) answers
       OKAY and holds the restart until its end. From T0(L) on it answers
       SLAVEERROR, starts no swap and the write lands, with INIT shown from
       T0(L) + 1 after a phase of full length
     - in place
   * - top_thp_arm_restart_exchange
     - an EXCHANGE with ``PARTNER_ARMED`` set and our ``ARM`` taken in
       T0(L) + 2, + 1 or 0, so the check fails and restarts: the ``ARM``
       answers SLAVEERROR and a shadow precoder write in the next cycle
       lands. Then an ``ARM`` in T0(L) - 1 answers OKAY, the write behind it
       is refused and TRACK follows
     - in place
   * - top_thp_start_meets_armed_swap
     - master at 400 MBd in an EXCHANGE of 2,048 beats with ``PARTNER_ARMED``
       and our ``ARM`` set well before its end, and a ``START`` taken in
       T0(L) - 2. It would act in T0(L) + 1, where the armed swap starts, so
       it must answer OKAY and act in the cycle ``SWAP_PENDING`` falls,
       T0(L) + 1 + ``SEC_TXDAC_LAT``. TRACK shows from T0(L) + 1, INIT only
       from the cycle after the fall and never while ``SWAP_PENDING`` is
       high, ``irq`` rises for ``SWAP_DONE`` in that cycle, no assertion
       fires, and the trace matches the model
     - in place
   * - top_thp_rate_meets_armed_swap
     - the same EXCHANGE with a ``CTRL`` write that changes ``RATE`` taken
       in T0(L) - 2, so that it takes effect in T0(L) + 1 with
       ``SWAP_PENDING`` high. The write must answer SLAVEERROR and ``CTRL``
       must read as before. The test checks both itself, because a fault
       that the design and the model share passes the trace check
     - in place
   * - top_swap_after_halted_start, top_thp_swap_after_halted_start
     - master at 400 MBd in CANCEL with 300-beat phases. A ``SWAP`` and a
       ``START`` are taken in consecutive cycles, so the ``START`` waits for
       the swap, and a ``HALT`` acts in the cycle ``SWAP_PENDING`` falls,
       with the ``START``. A ``SWAP`` judged in that cycle answers
       SLAVEERROR and one judged in the next cycle answers OKAY and runs.
       IDLE shows from the cycle after the fall, with no INIT and no
       ``retrain_req``, and the trace matches the model
     - in place
   * - top_thp_armed_sweep_start_400, top_thp_armed_sweep_start_200,
       top_thp_armed_sweep_halt_400, top_thp_armed_sweep_halt_200
     - master with 300-beat phases and an EXCHANGE of 512 beats, armed at
       both ends, with one ``START`` (or ``HALT``) per round taken in
       T0(L) - 3 to T0(L) + 3. Every one answers OKAY. Acting in T0(L), it
       shows INIT (IDLE) from T0(L) + 1, so TRACK never shows, the arm is
       cancelled and the marker word stays in the shadow precoder bank. Acting
       later, TRACK shows from T0(L) + 1 and the swap runs to its end with one
       ``irq`` rise. A ``START`` acts in the cycle ``SWAP_PENDING`` falls at
       the earliest, and a ``HALT`` shows IDLE three cycles after it is
       taken, even while the swap runs
     - in place
   * - top_thp_armed_sweep_commands_400, top_thp_armed_sweep_commands_200
     - the same rounds with a ``SWAP`` of class 1, 2 and 3 and an ``ARM`` in
       every cycle from T0(L) - 3 to T0(L) + 3. Every ``SWAP`` answers
       SLAVEERROR and changes no bank. An ``ARM`` answers OKAY up to T0(L)
       and SLAVEERROR after it, and ``PRECODER_ARMED`` is low after the swap.
       Five more rounds put a ``CAPTURE`` in one cycle (or three refused ones
       from T0(L) + 1) and writes to the echo, NEXT, FEXT, FFE and precoder
       shadow words, a live precoder word and ``CTRL`` with ``RATE`` kept in
       the others. Receive shadow writes land up to T0(L) and answer
       SLAVEERROR while ``SWAP_PENDING`` is high, precoder and live writes
       are refused throughout, and a ``CAPTURE`` up to T0(L) sends its packet
     - in place
   * - top_thp_armed_sweep_rate_late, top_thp_armed_sweep_rate_early
     - ``AUTO_RETRAIN`` set and one ``CTRL`` write changing ``RATE`` per
       round, taking effect from T0(L) - 3 to T0(L) + 6 at 400 and 200 MBd.
       It answers SLAVEERROR with ``CTRL`` unchanged from T0(L) + 1 through
       the cycle ``SWAP_PENDING`` falls. Accepted before that, INIT shows
       from the cycle after it and the swap never starts. Accepted after,
       TRACK and the whole swap come first. The line follows every accepted
       change
     - in place
   * - top_mse_rule
     - ``MSE_EQ_THRESH`` above ``MSE_DIV_THRESH`` diverges after
       ``DIV_COUNT`` decisions of TRACK, and with the rule kept
       (``MSE_EQ_THRESH`` at reset, ``MSE_DIV_THRESH`` at one level squared)
       a start-up at reset stays in TRACK below ``MSE_DIV_THRESH``
     - in place
   * - top_cadence_irq
     - a sample beat without its symbol beat sets ``CADENCE_ERR`` and
       raises ``irq``, a zero bit and a disabled byte lane leave it, its
       W1C clears it, and the beat counts hold afterwards
     - in place
   * - top_gap_400
     - a gap of a few cycles in both streams at 400 MBd is no error, and
       the decisions after it match the model
     - in place
   * - top_pending_writes
     - single writes presented on eight cycles in a row from the first cycle
       after reset with ``waitrequest`` low, then write bursts mixed with
       single writes: never more than four writes pending (a burst counts
       once, from its first beat through its response), every write
       answered OKAY and the last value read back. The MM monitor applies
       the same limit in every test
     - in place
   * - top_track_long_400
     - the slave from the loaded long-cable set at 100 ppm locks within the
       lock wait plus 4,096 beats and stays in TRACK for twice the reset
       ``LOCK_LIMIT`` without ``DIVERGE``
     - failing: at reset values the MSE count ends TRACK, as the
       specification now requires of this line (known issue)
   * - top_thp_track_long_400
     - the same run in the THP build with ``LOCK_MSE`` and
       ``MSE_DIV_THRESH`` raised to 0x004C00 as software does for a long
       line: TRACK for twice ``LOCK_LIMIT`` without ``DIVERGE``, trace exact
       against the model, and the model's slicer SNR over the second half of
       the run within 0.5 dB of the float twin of the receiver on every pair
       (``dv.model.thp_track_twin``), the symbol errors of both printed
     - in place
   * - top_thp_track_long_400_reset
     - the same line at reset thresholds: ``STATUS.LOCK`` never read 1 once
       the pairs are selected, and TRACK ends with ``DIVERGE`` and ``irq``
       within ``DIV_COUNT`` plus 2^(LEAK + 1) beats of the reset values,
       the bound for any line above 0.171 level squared
     - in place
   * - top_track_long_200
     - the run of ``top_track_long_400`` on the long cable at 200 MBd at reset
       thresholds, lock drops counted and printed
     - in place
   * - top_track_hold_short_400, top_track_hold_mid_400,
       top_track_hold_long_200, top_thp_track_hold_short_400,
       top_thp_track_hold_mid_400, top_thp_track_long_200
     - lines that PAM16 decisions hold, from the loaded set at 100 ppm with
       every divergence and lock register at reset: lock within 2,048
       beats and read at every poll after that, ``LOCK_LOST`` and
       ``DIVERGE`` never set for twice ``LOCK_LIMIT`` (65,536 beats), at
       most 1 % symbol errors per pair over the last 8,192 beats, the MSE
       range printed
     - in place
   * - top_track_lock_loss, top_thp_track_lock_loss
     - a locked slave whose far end turns to -2,500 ppm: ``STATUS.LOCK``
       falls with ``LOCK_LOST`` within 4,096 beats and does not return,
       TRACK ends with ``DIVERGE`` by the lock or MSE count at reset values
       within ``LOCK_LIMIT`` beats, and the one ``retrain_req`` starts the
       slave's whole start-up back to TRACK, trace exact against the model
     - in place
   * - write responses
     - every top-level trace records each write and its response, and the
       checker compares each response with the model's judgement
     - in place

Linked ports
~~~~~~~~~~~~

The linked testbench (``dv/tb/sec_tb_link.sv``) runs both ports from one
simulation clock and models the interpolators as the front end's clocking
by role. A slave's ``phase_code`` moves its whole sampling and transmit
clock, so its echo and NEXT stay put while its view of the master moves. A
master's ``phase_code`` moves its ADC's sampling phase alone. The master
therefore samples the slave's symbols at its own code less the slave's,
plus the fraction of a symbol that the cable's round trip leaves. That
fraction is 0 unless a run gives ``+round_trip_codes=N`` (0 to 127), which
makes the master sample the slave's symbols N codes later for the same
slave phase. For example, on the short cable at 400 MBd the slave of
``top_link_short_400`` settles 18 to 19 codes late, which leaves the master
at phase 109 to 110 (MMSE SNR 35.5 to 35.7 dB) with N = 0, at phase 58 to
59 (28.1 dB, the MMSE solver's worst) with N = 77 and at phase 25 to 26
(32.8 to 32.9 dB) with N = 44.

The echo and NEXT responses of the cable model are symbol-spaced, so they
do not move when a master moves its ADC phase. This is exact while the
master's code stays constant, as ``PHASE_CFG.MASTER_CODE`` keeps it, and a
test in which the master's phase moves in a start-up sees its cancellers
undisturbed by the move, which is optimistic.

FEXT residual against the twin
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``dv.model.fext_track`` replays the trace through the model and then runs a
real-valued twin of the FEXT filter of the THP build: u at lags 2 and 3, the
rebuilt w from lag 4, adapted from zero at the INIT before TRACK at the same
decisions and with the same shifts as the model, each on its own error sign,
with every update landing at once. Both take the FFE output and the
decisions from the model, so their errors differ only by the FEXT term.

Over the second half of TRACK we fit the least-squares FEXT set of the same
structure, for each victim, to what FEXT has to remove. Its error power is
the floor, and the FEXT residual of a set is its error power less the floor
(0 if below). The model must meet, for every pair::

    residual_model <= 2 * residual_twin + 2 * (T + R)
    T = sum_k E[x_k^2] * 2^-28 / 3
    R = (42 * 2^-15)^2

The reason is that the model's FEXT term is that of its 24-bit live set
read at 18 bits, plus the rounding of the products on o. The live set runs
the twin's sign-error LMS with the same steps, and its dithered steps have
the exact expectation, so its deviation from the floor set has the twin's
power. The 18-bit read adds an error in [0, 2^-14) to each of the 48 taps,
of mean square at most ``2^-28 / 3`` times the power of that tap's
regressor (T), and the 42 products on o of one decision are each rounded by
at most 2^-15 (R). With ``|a + b|^2 <= 2 |a|^2 + 2 |b|^2`` the sum of the two
stays within the bound, and the factor 2 on the twin's residual leaves 3 dB
for the two LMS runs being different realizations. The check also fails if
the power of the twin's FEXT term is less than 10 dB above T + R, where the
comparison would only measure quantization, or if fewer than half the
TRACK decisions have an aggressor decision outside the PAM16 range (a
nonzero partner modulo count) in their FEXT span.

With the reset step table the FEXT steps of TRACK are fine (shifts 20 to
22). On the mid cable the other impairments are about 13 dB above FEXT in
the error, so a sign-error update moves a FEXT tap towards its optimum
slowly, and neither set need be near the floor after 16,000 decisions. The
test therefore compares model and twin as they stand and does not ask
either of them to have converged.

Formal
------

``make formal`` proves with SymbiYosys that the diagnostics source sends a
beat only when ready was high one or two cycles before, sends the header and
every buffer word once and in order with the right framing and ``empty``, and
never stalls while ready stays high. The proof is unbounded (ABC PDR), and a
cover task shows a long packet ending after the sink paused.

The saturation proofs show that every update adder returns the saturated
exact value of the coefficient plus or minus the step and its dither carry,
with its overflow event exactly when it clips, and the same for the ingress
trim, the timing integrator and the clip counters. The command unit's swap,
``START`` and ``CAPTURE`` timing is proved unbounded at 8 echo taps. The
management transport, with the register file and windows cut away, is proved
unbounded by k-induction over the harness invariants: a command of free
choice gets its answers after exactly those owed before it and of its own
kind, within the allowance, the pending-read and pending-write limits, the
write-beat order and the ``reset_req`` drain of reads and write beats. The answer within 10
cycles, the SLAVEERROR of a write taken under ``reset_req`` and a write's
answer no earlier than its last beat acts are checked to depth 12. The swap
proof starts an 8-tap chain from reset and shows, unbounded by PDR, that only
each tap's own exchange changes its live bank during a wavefront and that
every output comes from one set. Only its cover task is bounded, at depth 40.
Each property is also a concurrent assertion in its unit's bound checker.

A mutant that no test can reach is proved equivalent to the unchanged unit
instead, by a miter that ``make mutants`` runs against the unchanged tree.
The FEXT rebuild's tail read from ``history_next`` (m073) is compared at two
taps under the 200 MBd cadence at one rate, with induction invariants that
relate the two copies' state. The command unit without its claim of the
cycle after a CAPTURE pulse (m071) is compared with ``capture_busy`` free
but high in the cycle after a pulse, and a second task per build proves that
sec_diag keeps that promise, with the packet source cut to what the
diagnostics source proof shows of it.

The full-size start-up acceptance (``make startup-acceptance``) runs outside
``make test``, because each of its six start-ups takes about ten minutes in
the model.

Cover points
------------

The top-level and unit tests must reach these: both rates; every bulk delay
skew pattern with the latest pair on each of the four pairs; every aggressor
slot; PAM2 and PAM16; every SLAVEERROR case; bursts of 1, 2, 127 and 128
beats; four reads pending with two allowance commands; ``reset_req`` with an
open write burst, with pending reads and during a swap; a swap of each
class; saturation of trim, residual, FFE output and soft value. The slicer
error never saturates, because a decision is the level nearest to the soft
value, whose own saturation at 128 levels keeps the error inside its range.

Coverage
--------

Coverage is measured with Verilator's own instrumentation on the builds the
tests already use. With ``COVERAGE=1`` the unit testbenches and the reduced
DFE and THP top testbenches (``tb/small`` and ``tb/thp_small``) are built
with ``--coverage-line``, ``--coverage-user`` and ``--coverage-toggle``, and
every test that runs on them writes its own file,
``$(BUILD)/coverage/<test>.dat``. The full-size and linked-port top builds
stay plain because they are the slowest to build and the reduced builds
elaborate the same code. ``make coverage`` merges the unit tests, the DFE
top tests and the THP top tests into one file each with
``verilator_coverage``, writes an annotated copy of the sources and a list
of what was missed under ``$(BUILD)/coverage/merged``, and prints the tables.
CI runs the whole suite instrumented and then reads the figures::

    TEST_JOBS=$(nproc) make COVERAGE=1 test
    make coverage

``make coverage-tests`` runs only the unit tests and the reduced top tests
with instrumentation and then ``make coverage``. A build folder must not mix
plain and instrumented binaries, because ``make`` does not rebuild a binary
when only ``COVERAGE`` changes. Only the two top builds depend on the port
configuration described below, so a unit testbench built before a change
to that configuration must be deleted by hand.

The generated simulation main writes its coverage file into the working
directory, where tests that run side by side would overwrite each other. The
coverage builds therefore link a ``$finish`` hook (``VL_USER_FINISH``) that
takes the file name from ``SEC_COVERAGE_FILE``, which ``make`` sets for every
``test-<name>`` target. A test that ends without ``$finish`` writes no file.

Toggle points are wanted on module ports only, because a toggle point on
every coefficient store would slow the top builds for little gain. At every
``make`` with ``COVERAGE=1``, ``coverage_report.py --config`` reads
``rtl/*.v`` and writes ``$(BUILD)/coverage/ports.vlt``, a Verilator
configuration that turns coverage off on every declaration that is not a
port, and on the testbench and checker files. It is rewritten only when its
text changes. A port declaration is recognized by its direction keyword at
the start of a line and its trailing comma, as the house style writes it.
Declarations with an assignment, and those inside functions and tasks, keep
their coverage, because Verilator places branch points on the conditional
operators of a declaration and counts a function's declarations among the
lines of its block. With these kept, the line and branch points of a unit
testbench are the same with and without the configuration.

Figures
~~~~~~~

Each build has its own figures. The DFE build counts the points of
``rtl/sec_dfe.f`` that the reduced DFE top elaborates, and the THP build
those of ``rtl/sec_thp.f`` that the reduced THP top elaborates. A point is
hit when that top's own tests or any unit test reach it, because a unit test
runs the same source line whatever its parameters. Points are merged over
instances by source position. Code that only a unit test elaborates (for
example a generate branch for a parameter value neither top uses) is left
out of both builds, and code of one build's generate branches does not
count in the other. A module that a later change adds to a file list is
picked up from the list. The report names the listed files a top does not
elaborate (the THP build has no DFE, so sec_slicer_bank and sec_slicer_lane
are missing from it), and a listed file that neither top elaborates fails
the run.

Lines and branches are counted over ``rtl/*.v``, separately for each file
and in total. A line is a source line that belongs to a ``v_line`` block,
and a branch is a ``v_branch`` point. Verilator counts procedural code only,
so continuous assignments are seen through the toggle figure.

The toggle figure counts ports, each merged over all instances of its
module. A port is toggled when every bit has risen and fallen, partly
toggled when some bit has, and never toggled when no bit has. The figure has
no limit. Every port never toggled is listed with the reason from
``dv/coverage/exclusions.txt``, or with "no reason given".

``make coverage`` fails when any of these holds:

.. list-table::
   :header-rows: 1

   * - Check
     - Limit
   * - lines hit in either build, after exclusions
     - below 90 %
   * - branches hit in either build, after exclusions
     - below 90 %
   * - a cover point of the test plan, over every test
     - never hit
   * - a file of either list
     - elaborated by neither top
   * - a port of an elaborated module
     - has no toggle points
   * - a unit test group, the DFE top tests or the THP top tests
     - wrote no coverage file
   * - an exclusion
     - names a file without points, or a toggle reason names a port that
       toggles

Exclusions are listed in ``dv/coverage/exclusions.txt`` with file, line
range, kind and reason. Only code that no legal stimulus reaches belongs
there. Code that simply lacks a test stays in and counts as a miss.

Cover points
~~~~~~~~~~~~

The cover points above are ``cover property`` statements in
``dv/coverage/sec_cover_points.sv``, which the coverage builds bind into the
RTL modules where each point is visible. They are counted by label over all
instances.

.. list-table::
   :header-rows: 1

   * - Label
     - Bound into
     - Hit when
   * - ``rate_400``, ``rate_200``
     - sec_top
     - a decision leaves at that rate
   * - ``latest_pair_0`` to ``latest_pair_3``
     - sec_top
     - a decision leaves while that pair alone has the smallest
       ``DELAY_p.BULK``
   * - ``pam2``, ``pam16``
     - sec_top
     - the slicer decides on that constellation
   * - ``swap_class_1`` to ``swap_class_3``
     - sec_top
     - a swap of that class starts
   * - ``reset_req_swap``
     - sec_top
     - ``reset_req`` rises while a swap is pending
   * - ``slverr_read``
     - sec_top
     - a read beat answers SLAVEERROR
   * - ``read_burst_N``, ``write_burst_N`` (N = 1, 2, 127, 128)
     - sec_csr_mm
     - a burst of N beats is taken
   * - ``reads_pending_allowance``
     - sec_csr_mm
     - four or more reads pending and both allowance commands taken
   * - ``reset_req_write_burst``, ``reset_req_pending_reads``
     - sec_csr_mm
     - ``reset_req`` rises with a write burst open, or with reads pending
   * - ``slverr_write_register``, ``slverr_write_unmapped``,
       ``slverr_write_live``, ``slverr_write_swap_pending``, ``slverr_drain``
     - sec_csr_cmd
     - a write beat answers SLAVEERROR for that reason
   * - ``slverr_cmd_several``, ``slverr_swap_class_0``, ``slverr_swap_busy``,
       ``slverr_capture_busy``
     - sec_csr_ctl
     - a ``CMD`` write is refused for that reason
   * - ``aggressor_slot_0`` to ``aggressor_slot_2``
     - sec_fext
     - a FEXT coefficient group of that slot is updated
   * - ``sat_trim``
     - sec_ingress
     - a trimmed sample saturates
   * - ``sat_residual``, ``sat_ffe_output``
     - sec_ffe
     - a residual or an FFE output saturates
   * - ``sat_soft``
     - sec_slicer_lane, sec_slicer_modulo
     - a soft value saturates
