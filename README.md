# Senecio-EC

Senecio-EC is the DSP between the analog front end and the PCS of one
four-pair multi-gigabit copper Ethernet port. It cancels echo, NEXT and FEXT,
equalizes each pair with a 32-tap FFE and a 24-tap DFE (or, in the THP build,
a modulo slicer behind the partner's precoder), adapts every filter itself,
runs its own start-up sequence, recovers timing in slave mode and hands PAM16
decisions and soft values to the PCS at 400 or 200 MBd per pair. It runs on
one 400 MHz clock and is managed over an Avalon-MM slave. The ports,
registers, formats, latency and adaptation timing are specified in
`doc/interface.rst`.

```
   s_txsym                                                      m_txdac
  ------------------------>+------------+----------------------------->
                           | sec_txhist |  transmit history, THP precoder
                           +------------+
                                 |   one symbol per chain
                                 v
                    +-----------------------+
                    | u_echo       u_next   |  sec_replica, 4 x 320 and 12 x 128 taps
                    +-----------------------+
                                 |   replicas, ready before their sample
                                 v
   s_sample  +-------------+  +---------+  y  +------------+  m_decision
  ---------->| sec_ingress |->| sec_ffe |---->| sec_slicer |-------------->
             +-------------+  +---------+     +------------+
              trim, clip,      residual,        ^      |
              bulk delay       32-tap FFE       |      | decisions
                                    FEXT tables |      v
                                    and tail  +----------+
                                              | sec_fext |
                                              +----------+

   sec_adapt   sign-error LMS on every filter, group updates, INIT writes
   sec_train   start-up sequencer, MSE and cancellation monitors, retrain
   sec_timing  Mueller-Muller loop driving phase_code     --> phase_code
   sec_diag    echo snapshot packets                      --> m_diag
   s_mm <--> sec_csr   registers, live and shadow coefficient windows,
   irq  <--            bank swap, counters, reset_req drain
```

## Builds

Two builds come from one source through the `THP` parameter of `sec_top`.

| Build | File list | Status |
| --- | --- | --- |
| DFE (plain transmit, receiver DFE) | `rtl/sec_dfe.f` | ships |
| THP (transmit precoder, modulo slicer) | `rtl/sec_thp.f` | lint, elab, unit and top-level tests; see Known issues for its start-up |

Bound checkers are listed in `rtl/checkers.f` (and `rtl/checkers_thp.f`) and
are compiled into every simulation with assertions on.

## Features

Every unit runs at the top level, in the DFE build at full size and at both
rates, and in the THP build at reduced size and both rates. Decisions, soft
values, line-driver words, `train_state`, `retrain_req`, `phase_code`,
diagnostics packets, the `irq` pin, write responses and the
coefficients, MSE and status read back over the management port match the
bit-accurate Python model exactly in the top-level tests, with adaptation
running. The checker leaves a value alone where the model cannot fix it: the
`irq` pin once an enabled cause has open timing, the `STATUS` and
`IRQ_STATUS` fields the model does not follow cycle by cycle, `phase_code`
after the first code the model cannot follow (and with it `LOCK_LOST` and
`OVF_TIMING`), write responses open around
`reset_req`, and a packet whose snapshot holds a word the model cannot
fix. The units, each with its own unit tests:

- ingress with DC offset and gain trim, clip detection and per-pair bulk
  delay applied less the smallest of the four settings
- transmit history feeding every canceller chain at its alignment depth,
  regressor reads for adaptation and quiet; in the THP build the 24-tap
  Tomlinson-Harashima precoder with its first-tap loop closed in one cycle
- echo (4 x 320 taps) and NEXT (12 x 128 taps) cancellers in transposed form,
  with live and shadow banks, guard bits and group ports
- residual subtract and the 32-tap FFE with 8 precursor taps, whose update
  step is formed once per residual and carried down its history
- FEXT on lags 2 to 17, with level tables for lags 2 to 4 and a chain from
  lag 5; in the THP build lags 2 and 3 stay level tables on the unfolded
  decisions, and lags 4 to 17 run on each partner pair's precoded sequence,
  rebuilt from our decisions with the set we computed for the partner
- the DFE slicer with tap 1 closed in one cycle by speculation, PAM16 and
  PAM2; the modulo slicer in the THP build, with a 24-tap training feedback
  filter on the PAM2 decisions of EQUALIZE whose taps, frozen at the end of
  EQUALIZE, are the precoder set the partner needs (read at `0xD80`)
- adaptation: delayed sign-error LMS on every filter, a rotating eighth of
  each canceller per symbol, every step finer than one live LSB rounded with
  a dither from a 20-bit LFSR per updater so that its expectation is exact, the canceller error filtered by a rounded 8-bit
  copy of the FFE taps (at the shift of `FILT_CFG`) in reversed time order,
  freezes on `CTRL.FREEZE`, swaps, `reset_req` and clip bursts, the
  first-precursor hold and the INIT writes (FFE main tap from `FFE_INIT`,
  reset 0.25, above what every cable needs); the echo and NEXT steps of each
  victim pair follow the weighted least-squares rate in powers of two with
  quarter-bit logarithms (`STEP_RULE`, on at reset): the error power from
  the pair's residual average in CANCEL and from its MSE less the FFE main
  tap's gain afterwards, a weight accumulator cleared at INIT and capped at
  `W_CAP`, and the step table entry as the coarsest step; in optional gain
  gears at the start of EQUALIZE (`GEAR_LEN_1.GAIN_GEARS`, reset 0) only the
  FFE main tap adapts, and the DFE, training feedback filter and FEXT wait
- the start-up sequencer (IDLE, INIT, CANCEL, QUIET, EQUALIZE, TRACK in the
  role order, and EXCHANGE before TRACK in the THP build, entered only when
  both ends have armed their precoder swap), eight gears per phase each twice
  as long as the one before, per-pair MSE, SNR and cancellation monitors with
  8 fraction bits below the sample, checks, divergence (`MSE_DIV_THRESH`
  at reset 0.148 level squared in both builds, between the lines PAM16
  decisions hold and the lost ones, whose sliced error stays near 1/3) and
  retrain
- the timing loop with lock detection, driving `phase_code` in slave mode,
  which in EQUALIZE takes a decision only while the eye is open and counts
  every eye of the gain gears as closed; with the
  reset `FFE_HOLD` it holds back its proportional step in EQUALIZE until
  the eye has been open for 4,096 decisions in a row, while its integral
  term already takes the frequency, and the first FFE precursor adapts
  freely until then and is held at its own live value from the first
  decision the loop takes; lock needs the detector average inside its
  window, the eye open on every selected pair for 4,096 decisions in a row
  (in TRACK a run of one or two closed eyes is let pass),
  a frequency term below about 490 ppm and every selected pair's MSE below
  `LOCK_MSE` (0.148 level squared at reset, as `MSE_DIV_THRESH`, because
  in the THP build the folded error of a lost loop keeps the eye open) for
  the whole wait, an
  MSE at or above it restarting the wait as a closed eye does, so a turning
  phase or a lost THP slicer never claims it, and a slave that stays in TRACK without
  lock for `LOCK_LIMIT` symbols (reset 32,768) raises `DIVERGE` and
  retrains; a slave whose EQUALIZE ends in a restart, or whose TRACK ends
  by the lock count, moves its phase by half a symbol, so a start phase
  whose eye never opens is not tried again; inside EQUALIZE a slave retries
  its acquisition half a symbol away, with its FFE and DFE (or training
  feedback filter) cleared and the gears started again, once the
  proportional path has moved its phase half a symbol since the attempt
  began, or once the attempt has run `ACQ_TRY.LIMIT` decisions without
  settling (reset 0, off), and counts the retries in `ACQ_TRY.RETRIES`
- echo snapshots captured from the adapter's group reads and sent as
  Avalon-ST packets with readyLatency 1 and readyAllowance 2
- the management slave with pipelined reads, bursts, the waitrequest
  allowance, responses, interrupts, clip counters and the `reset_req` drain
- live and shadow coefficient banks swapped as a wavefront at one decision
  index

The testbench is module-based SystemVerilog (`dv/tb`, `dv/bfm`,
`dv/models`): an Avalon-MM master BFM that uses the full allowance with
random bursts and gaps, Avalon-ST source and sink BFMs, and behavioral
cable, ADC, phase interpolator, far-end transmitter and PCS models. Every
top-level run writes a trace that `python3 -m dv.model.check` replays
through the reference model in `dv/model`, which also carries a
floating-point twin that adapts with the same structure. A second
testbench joins two ports, one master and one slave, through one cable and
a front end whose round trip is 8 symbols plus any fraction of a symbol a
run asks for, in either build. Its interpolators act by role: the slave's
code moves its whole sampling and transmit clock, the master's moves only
its ADC phase. In the THP build it plays the software that carries each
port's precoder set to the other.
SymbiYosys proves the diagnostics source, the saturating adders, the pair
monitors, the command unit's timing, the management transport's order and
drain, and the swap of a small canceller chain (`dv/formal`, depths under
Measured results). The test
plan is `doc/test_plan.rst`.

The top-level tests whose names end in `_full` run at full size. The others,
the linked ports and the model's reduced start-ups
(`model_startup_<cable>_<rate>`) run at 64 echo and 32 NEXT taps, on cable
responses cut to that span where a test needs the line cancelled completely,
because full size adds run time and nothing else to what they check. The
start-up targets themselves are measured at full size by
`make startup-acceptance`, outside CI. Six linked runs that add
nothing over a shorter one run by name (`make test-<name>`) and as cases of
`make link-sweep`, but not in `make test`: the short cable and the early
start at 200 MBd (`top_link_short_200`, `top_link_early_200`,
`top_link_thp_short_200`), -100 ppm at 200 MBd (`top_link_ppm_m100_200`,
`top_link_thp_ppm_m100_200`) and the round trip between the best and the
worst fraction (`top_link_trip_between`). Six THP linked runs whose DFE
runs are in `make test` run by name only as well, to keep CI's time: the
mid and long cable at 200 MBd, the short cable at 400 MBd, the early start,
-100 ppm at 400 MBd and +100 ppm at 200 MBd (`top_link_thp_mid_200`,
`top_link_thp_long_200`, `top_link_thp_short_400`, `top_link_thp_early`,
`top_link_thp_ppm_m100`, `top_link_thp_ppm_200`). The THP start-up they add
over the DFE runs (EXCHANGE and the armed precoder swap) runs in
`top_link_thp` and its armed cases. The figures below of runs outside
`make test` are from runs by name, the last of the six THP runs on the
RTL before the armed-swap mends of sec_csr.

## Running

```
make lint test elab
```

This needs GNU make, Verilator 5.052, slang, Yosys with `read_slang`, eqy,
SymbiYosys with Yices, Bitwuzla and ABC, a C compiler, rsync, and Python 3.11 with NumPy
and SciPy. `.ci/run` installs what it can find missing and runs the same
targets with coverage, the formal proofs and the mutants. The tests run
one per core (`nproc`) with the proofs beside them, the slowest
tests (`dv/slow_tests.txt`) first. With coverage, the reduced top-level tests
of that list run on plain builds of the reduced testbenches, because the
instrumented builds simulate them several times slower (the simulation of
`make COVERAGE=1 test-top_startup_mid_400` took 210 s CPU on the instrumented
DFE build and 61 s on a plain one).
Merging the last run's coverage files without those 26 tests gave the same
line, branch, port toggle and cover point figures in both builds. The
testbench builds start beside lint, at most one for every two cores, the
plain reduced ones first. The mutants run on three quarters of the
cores after them, because a mutant's build and test must finish within its 600-second
time-out, with the coverage report and elaboration beside them. A mutant's
test that `make test` passed in the same tree, with no file changed since, is not run again as
its baseline. `make test` prints the wall-clock
and CPU seconds of every test. Five testbench builds start beside lint:
the reduced DFE, full DFE and reduced THP tops with coverage, and the linked
ports of each build. Every group of tests runs in a process of its own and
so compiles as a function of its own, which makes each build slow. When
four of them were built side by side, before the THP linked ports were
added, each took 3 to 14 minutes of compile. The full-size DFE and THP builds serve a few short runs, so
they are compiled without C++ optimization. With a layout run on the
machine, the full-size THP build and its one test,
`top_thp_frozen_mid_400_full` (`make test-top_thp_frozen_mid_400_full`,
also run by `make test`), took 4 minutes (342 CPU
seconds, 18 of them in the simulation), where at -Os they took 34 minutes and
2,725 CPU seconds in an earlier full run. The last full `.ci/run` ran on a
clean clone on the 8-core machine with unit syntheses, a layout, a
whole-block synthesis and test builds beside it, and passed in 3 hours
31 minutes (12,692 s): `make test` ran 364 passing tests and 13 listed
known failures (47,561 CPU seconds in the tests, about twice the 23,737 of
the run before it on a less loaded machine), and the mutants, formal
proofs, coverage report and elaboration passed. Three tests and their known-failure
entries were added after that run and have been run on their own. The reduced THP coverage build
is the longest step before the THP tests can start.

| Target | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the DFE build as Verilog-2005, then again with the bound checkers as SystemVerilog, then the THP build |
| `make test` | every registered unit and top-level test, with the tally at the end |
| `make COVERAGE=1 test` then `make coverage` | the same with Verilator's line, user and port toggle coverage in the unit and both reduced top testbenches, the long top tests of `dv/slow_tests.txt` excepted, then for each build the lines and branches of the code its reduced top elaborates, its ports toggled and the test plan's cover points, failing below 90 % of lines or branches in either build or on a cover point never hit |
| `make elab` | Yosys over both builds at full size, failing on any latch that drives logic, initial value, combinational loop, undriven or multiply driven net |
| `make synth UNIT=<module> [PARAMS="-set NAME=VALUE"]` | ORFS synthesis of one module on ASAP7 and its worst timing over the WC and BC corners with a 2.5 ns clock, into `build/synth/<module>/`, failing on a negative worst setup slack or on a timing summary it cannot read |
| `make synth-top [BUILD_KIND=dfe\|thp]` | the same for the whole block at the place-and-route sizes of `syn/pnr.mk`, into `build/synth/sec_top_<kind>/` |
| `make formal` | every task of every `dv/formal/*.sby`; an unfinished or undecided proof fails |
| `make startup-acceptance` | the start-up acceptance at full size from the reset values, master, the three cables at both rates in parallel, through the bit-accurate model and its float twin, failing on any miss; outside CI, about 10 minutes a case |
| `make startup-acceptance-thp` | the THP build's start-up acceptance at full size from reset values, master, the partner precoding with our set from TRACK, through the model and its float twin in two passes per case, failing on any miss; outside CI, about 40 minutes for the six cases with two processes |
| `make mutants` | the active, waived and equivalent rows of `dv/mutants/table.tsv`, each applied to a copy of the tree and run against its test or its eqy or SymbiYosys proof, up to `MUTANT_JOBS` (4) at a time, the unit testbenches that build slowest first |
| `make pnr [UNIT=<unit>]` | the stock OpenROAD flow on ASAP7 for every unit of `syn/pnr.mk` one after another (or one unit), at its reduced sizes from one config and one SDC, then `syn/pnr_report.py` over the reports, failing on any unrouted net, router DRC violation, negative setup or hold slack at WC or BC, or missing report; without UNIT it also runs `pnr-gate`, `pnr-gate-top` and the THP build's `synth-top`, which fails on a negative setup slack |
| `make pnr-gate` | synthesis of the DFE build at the layout sizes and its reset from unknown state in Icarus, both streams running with every interrupt cause enabled, failing on any unknown control output or on `irq` high |
| `make pnr-gate-top` | the same netlist in Icarus on the ASAP7 cell models through the frozen mid-cable case at 400 MBd, 2,048 beats past the flush, from a stimulus the model writes at run time, checked by `python3 -m dv.model.check`; the flip-flops power up at random values (dv/gate/sec_gate_flops.v) |
| `make test-top_link_mid_400_full` | the two linked ports from reset values at full size, outside `make test` |
| `make startup-rtl-full` | the same run on to 50,000 master TRACK beats, then every live echo and NEXT word of both ports read over MM and judged by `python3 -m dv.model.link_cancel` against the cable model, failing on any pair below 45 dB; outside `make test`, about 14 minutes with the build |
| `make link-sweep [SWEEP_OFFSETS="..."] [SWEEP_ROUND_TRIPS="..."] [SWEEP_PRODUCT=1] [SWEEP_CABLES="..."] [SWEEP_RATES="..."] [SWEEP_BUILDS="..."] [SWEEP_JOBS=4] [SWEEP_CHECK_JOBS=2] [SWEEP_PPM=0]` | the two linked ports from reset values, the slave starting -56 to 64 codes off in steps of 8 at a whole-symbol round trip and the round trip 0 to 112 codes over whole symbols in steps of 16 with the slave at offset 0 (`SWEEP_PRODUCT=1` runs every pair of the two), DFE and THP builds, the three cables at both rates, up to four simulations and two model checks at a time, one line per case, failing on any failing case; outside `make test`. A case takes about 1.5 minutes of simulation on an idle machine and about 3 minutes for each port's model check, so the default 276 cases take about 14 hours with four simulations and two checks at a time |

The sweep was last run on a part of its default cross only, at 400 MBd
with the slave at offset 0, two simulations and two model checks at a time
on the shared machine. The DFE build ran the short cable at the eight round
trips (`make link-sweep SWEEP_BUILDS=dfe SWEEP_CABLES=short SWEEP_RATES=400
SWEEP_OFFSETS=0 SWEEP_JOBS=2 SWEEP_CHECK_JOBS=2`) and the mid cable at 48,
64 and 80 codes (the same with `SWEEP_CABLES=mid SWEEP_OFFSETS=
SWEEP_ROUND_TRIPS="48 64 80"`), and the THP build ran the short cable at 64
and 80 codes. The slave's phase moved 15 codes in every DFE short-cable
case, none in the mid-cable cases and -6 codes in the THP cases, so the
round trip alone set the master's phase. The SNR is the cable's MMSE SNR
at the master's phase (`python3 dv/tb/link_phase_snr.py --curve short 400`
prints the whole curve, 28.1 to 37.5 dB on the short cable and 28.2 to
34.1 dB on the mid cable).

| Build, cable | Round trip (codes) | Master's phase | MMSE SNR (dB) | Both in TRACK at beat | Slave locked (beats into TRACK) | Worst pair's wrong decisions of 2,048, master / slave | Link restarts | Traces | Verdict |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| DFE, short | 0 | 113 | 36.1 | 246,025 | 158 | 0 / 0 | 0 | exact | pass |
| DFE, short | 16 | 1 | 37.2 | 246,025 | 158 | 0 / 0 | 0 | exact | pass |
| DFE, short | 32 | 17 | 34.3 | 246,025 | 158 | 0 / 0 | 0 | exact | pass |
| DFE, short | 48 | 33 | 31.7 | 246,025 | 158 | 6 / 0 | 0 | exact | pass |
| DFE, short | 64 | 49 | 29.7 | 246,025 | 158 | 1,926 / 1,711 | 1 | exact | fail |
| DFE, short | 80 | 65 | 28.8 | 246,025 | 158 | 1,933 / 1,711 | 1 | exact | fail |
| DFE, short | 96 | 81 | 31.4 | 246,025 | 158 | 8 / 0 | 0 | exact | pass |
| DFE, short | 112 | 97 | 33.8 | 246,025 | 158 | 0 / 0 | 0 | exact | pass |
| DFE, mid | 48 | 48 | 28.4 | 246,025 | 158 | 1,924 / 1,715 | 1 | exact | fail |
| DFE, mid | 64 | 64 | 29.3 | 246,025 | 158 | 1,932 / 1,715 | 1 | exact | fail |
| DFE, mid | 80 | 80 | 31.2 | 246,025 | 158 | 21 / 0 | 0 | exact | fail |
| THP, short | 64 | 69 | 29.4 | 254,217 | 158 | 1,937 / 1,933 | 1 | exact | fail |
| THP, short | 80 | 85 | 32.0 | 254,217 | 158 | 0 / 0 | 0 | exact | pass |

In the cases that restart, the master passes EQUALIZE, and its MSE count
then raises `DIVERGE` about 4,120 beats into TRACK, so the PCS takes the
slave along and the decisions counted afterwards are those of a new
start-up. On the mid cable at phase 80 the link holds TRACK, but the
master makes 21 wrong decisions of 2,048 on one pair, just over the 1 %
bound. The other offsets, cables and rates, and the THP build's other
round trips, have not been swept.

Mutant rows are drawn with `dv/mutants/draw.sh COUNT TEST MODULE...`, which
only appends. A new row is pending and becomes active once its unit's own
tests pass. A survivor gets a new test, a proof of equivalence with eqy or
SymbiYosys, or at most twice a waiver with its reason. `make mutants` counts a
test build that stops on a Verilator error as an error, never as a kill. Every
row is a deliberate bug for the tests to find, and none is in the product. Two
drawn faults (m013 and m067) read a `_next` value that is formed from the
mutated line itself, a combinational loop that does not build, so each was
replaced by hand with a fault of the same kind on the same line: m013 reads
the FFE broadcast mark one cycle early and m067 reads the dither LFSR one step
early. Both are killed by their tests (`ffe_datapath_400`, `adapt_unit_400`).
`DRAW_MATCH`, an extended regular expression, keeps a draw to the lines
whose code matches it. The rows on the THP build's FEXT rebuild path were
drawn with `DRAW_MATCH='rebuilt|REBUILT|lag4'`. Two of them needed a test
that reaches the mutated line. m077 is killed by `thp_fext_wired_200`,
because the 400 MBd case never takes its branch, and m078 by
`thp_fext_wired_update_400`, which rewrites lag 4 through the group port
while decisions run. Rows m079 to m100 were written by hand, on behaviour
that no drawn row reached: the lock detector's eye check and doubled window,
the lock and MSE divergence counts, the clip hold, the diagnostics framing,
the cadence check, the interrupt enables and clip counters,
the armed precoder swap, EXCHANGE, the slicer term, the THP carry-save tree,
the write hold's hazard, the echo swap mark, the MSE term of the lock wait and the settling wait's acquisition. Only m082 (the lock count
compared one beat late) survived at first, because the train testbench held
`LOCK_LIMIT` at 0, and `train_diverge_400` now runs the lock count. The table
holds 101 rows: 93 active, 6 proved equivalent and 2 waived. In the last full run all 93 active rows were killed.

m073 and m071 survive every test and are proved equivalent to the unchanged units. m073 reads
history entry k - 1 of the FEXT rebuild's tail from `history_next`, which
differs from the register only in a decision cycle, and the tail reads that
entry only in a cycle without a decision. Its miter runs both copies at two
taps from reset with decisions in any pattern, and k-induction shows that the
outputs, histories, held operands and tail registers agree. m071 drops the command unit's claim of the cycle
after a CAPTURE pulse, which `capture_busy` from sec_diag already covers.
Its proof has two parts in each build. The unchanged and the mutated unit
agree whenever `capture_busy` is high in the cycle after a pulse, and the
unchanged unit driving sec_diag keeps that promise. In the second part the
swap sequencer, the armed precoder swap and the packet source are cut to free
values, because they reach the capture path only through refusals, and the
source's `last_sent` may rise only while a packet is open, as the
diagnostics source proof shows. The same miter finds m072.

Lint waivers are kept in `rtl/lint/waivers.vlt`, in the Makefile and, for
the three unread wires of `sec_top`, on the wires by name, each with its
reason. Before placement, synthesis times the data paths only,
because the reset net has no buffer tree yet.

Software sees the block through `sw/sec_regs.h`, which the `regs_header`
test checks against `rtl/sec_defs.vh` and the register tables of the
specification.

## Measured results

| Result | Value | Measured by |
| --- | --- | --- |
| Sample-to-decision latency, both rates, skewed bulk delays with the latest pair on each of the four pairs (one skew pattern at full size) | 12 cycles + 8 symbols (20 cycles at 400 MBd, 28 at 200 MBd), identical in every run | `make test` (`top_impulse_400`, `top_impulse_200`, `top_impulse_400_full`) |
| Frozen-coefficient decisions against the model, full size, mid cable, 400 MBd | exact | `make test` (`top_frozen_mid_400_full`) |
| Sample-to-decision latency with snapshots and diagnostics backpressure beside the MM bursts, both rates | 12 cycles + 8 symbols | `make test` (`top_impulse_diag_400`, `top_impulse_diag_200`) |
| THP build latency with skew and MM bursts, both rates, and with snapshots under diagnostics backpressure beside them | 12 cycles + 8 symbols | `make test` (`top_thp_impulse_400`, `top_thp_impulse_200`, `top_thp_impulse_diag_400`, `top_thp_impulse_diag_200`) |
| THP build decisions and line-driver words with the partner precoding, three cables, both rates, 64 echo and 32 NEXT taps | exact | `make test` (`top_thp_frozen_*`) |
| The same at full size (320 echo and 128 NEXT taps), mid cable, 400 MBd | exact, partner modulo count nonzero on 5,601 of 25,404 decisions | `make test` (`top_thp_frozen_mid_400_full`) |
| Start-up from reset values as slave at 64 echo and 32 NEXT taps, mid cable, 400 MBd, only the alignment written: `train_state`, `phase_code`, decisions and soft values | exact against the model, lock in TRACK, at most 1 % symbol errors in the last 8,000 TRACK decisions (0 seen); MSE 0.047 to 0.054 level squared | `make test` (`top_startup_mid_400`) |
| THP master start-up from reset at 64 echo and 32 NEXT taps, mid cable, 400 MBd, reset phase lengths and gears, the testbench carrying the sets as software: decisions, line-driver words, `train_state` and reads | exact against the model, under 1 % symbol errors in the last 8,000 TRACK decisions (0 seen); MSE 0.041 to 0.054 level squared (SNR 32.0 to 33.2 dB) printed, with no bound | `make test` (`top_thp_startup_mid_400`) |
| THP build's exchange, armed precoder swap and interrupts from a start-up, the testbench playing the partner | exact against the model | `make test` (`top_thp_swap_precoder`, `top_thp_irq_events`, `top_thp_irq_timing`) |
| Single commands taken in each cycle from T0(L) - 4 to T0(L) + 2 around the armed precoder swap, THP build at 64 echo and 32 NEXT taps, 400 MBd: FFE shadow writes, with `CMD.CAPTURE` in T0(L) - 4, - 2 or 0 | writes judged up to T0(L) answered OKAY and written, later ones SLAVEERROR and not written, every capture answered OKAY, no assertion firing; responses, reads, packets and outputs exact against the model | `make test` (`top_thp_armed_swap_meet`) |
| `SWAP` (`SWAP_CLASS` 1) judged in each cycle from T0(L) - 2 to T0(L) + 2 of a CANCEL whose check fails (`CANCEL_CHECK.SHIFT` 31) and of an EQUALIZE whose check fails (`MSE_EQ` 0), master, `AUTO_RETRAIN` set, 300-beat phases, both builds at 400 MBd | OKAY up to T0(L) - 1, SLAVEERROR from T0(L) with no swap run (the shadow write taken in the next cycle is written), INIT from T0(L) + 1; traces exact against the model | `make test` (`top_swap_restart_check`, `top_thp_swap_restart_check`) |
| THP build, `ARM` judged in T0(L) + 2 down to T0(L) - 1 of an EXCHANGE with `PARTNER_ARMED` set | SLAVEERROR and no arm from T0(L) on, where the exchange fails and restarts; OKAY and TRACK in T0(L) - 1; trace exact against the model | `make test` (`top_thp_arm_restart_exchange`) |
| THP build, a shadow precoder write judged in T0(L) - 2 and `ARM` in T0(L) - 1, both rates | both OKAY, the armed swap takes the written word into the live set (the shadow bank keeps the old live word), line-driver words exact against the model, no assertion firing | `make test` (`top_thp_write_before_late_arm_400`, `top_thp_write_before_late_arm_200`) |
| Two linked ports from reset values with only role and rate written, short and mid cables at both rates and the long cable at 200 MBd, 64 echo and 32 NEXT taps, the slave starting at the usual phase or 33 codes earlier | both ports in TRACK within the nominal start-up length, the slave locked in TRACK (143 to 158 beats in) and never losing lock over 8,192 beats, at most 1 % symbol errors on each pair over the last 2,048 beats (no wrong decision on the short and mid cables from the usual start or from the early start at 400 MBd, 6 of 8,192 at the master on the long cable), both traces exact against the model | `make test` (`top_link`, `top_link_mid_200`, `top_link_short_400`, `top_link_long_200`, `top_link_early`), and by name (`make test-top_link_short_200`, `make test-top_link_early_200`) |
| Two linked THP ports from reset values, the testbench carrying each port's set to the other as software, short and mid cables at both rates and the long cable at 200 MBd, the restarts after a late arm or a START while armed, which begin 33 codes earlier | both ports in TRACK with the partner's set live, every state, armed flag and interrupt as specified, both traces exact against the model | `make test` (`top_link_thp`, `top_link_thp_short_400`, `top_link_thp_mid_200`, `top_link_thp_long_200`, `top_link_thp_late_arm`, `top_link_thp_retrain_armed`, `top_link_thp_early`), and by name (`make test-top_link_thp_short_200`) |
| Two linked ports from reset values at full size (320 echo and 128 NEXT taps), mid cable, 400 MBd, only role and rate written | both ports in TRACK at beat 246,281, the slave locked 158 beats into TRACK and its phase 0 codes from where it started, 0 of 8,192 master and 1 of 8,192 slave decisions wrong in the last 2,048 beats (bound 1 % per pair), both traces exact against the model | `make test-top_link_mid_400_full` |
| Two linked ports whose clocks are 100 ppm apart from reset, the slave slow or fast, mid cable, both rates, both builds, 64 echo and 32 NEXT taps | both ports pass EQUALIZE (MSE near its end 0.063 to 0.098 level squared at 400 MBd in the DFE build, the THP slave up to 0.129, against 0.75), both in TRACK, the slave locked in TRACK (158 beats in at +100 ppm, 400 MBd, DFE build), at most 1 % symbol errors on each pair over the last 2,048 beats (none at +100 ppm, 400 MBd, DFE build), both traces exact against the model. The slave takes the frequency on its integral term while the settling wait holds back the proportional step | `make test` (`top_link_ppm`, `top_link_ppm_m100`, `top_link_ppm_200`, `top_link_thp_ppm`, `top_link_thp_ppm_m100`, `top_link_thp_ppm_200`), and by name (`make test-top_link_ppm_m100_200`, `make test-top_link_thp_ppm_m100_200`) |
| Two linked ports on the short cable at 400 MBd from the usual start, the round trip 44 or 77 codes over whole symbols, so that the master samples the slave at phase 25 to 26 (MMSE SNR 32.8 to 32.9 dB) or 58 to 59 (28.1 dB, the solver's worst) | at phase 25 to 26 both ports in TRACK at beat 246,025, the slave locked 158 beats in, 1 of 2,048 master decisions wrong on two pairs and none at the slave, master MSE 0.067 to 0.085 level squared, both traces exact against the model. At phase 58 to 59 both ports reach TRACK, the master's MSE count raises `DIVERGE` about 4,120 beats in, and the PCS takes the slave along, both traces exact | `make test` (`top_link_trip_worst`, failing), and by name (`make test-top_link_trip_between`) |
| Both builds, mid cable, 400 MBd: after a clean start-up the slave, then the master, alone ends TRACK on its MSE count (`MSE_DIV_THRESH` 0), and the testbench's PCS takes the partner along with `CMD.START` | the partner shows INIT five cycles after the requester in every round, with no `retrain_req`, `DIVERGE` or `TRAIN_FAIL` of its own, both ports back in TRACK about 246,000 beats after each restart (THP build: about 254,000, both leave EXCHANGE five cycles apart, each with the other's set live), the slave locked 158 beats into TRACK, no wrong decision on any pair over the last 2,048 beats but 2 of 2,048 on one slave pair after the DFE build's first restart, both traces exact against the model | `make test` (`top_link_alone`, `top_link_thp_alone`) |
| Cancellation of echo and NEXT by the live sets of the same two ports, read over MM 50,000 to 78,160 beats into TRACK (beats 296,281 to 324,441), against the cable model's responses | master 42.2, 42.1, 43.4 and 43.9 dB, slave 40.5, 41.5, 41.6 and 43.1 dB (target 45 dB; the bit-accurate model's master start-up on this case reaches 41.5 to 42.2 dB at 300,000 symbols and 43.6 to 44.8 at 400,000), no wrong decision 37,500 to 50,000 beats into TRACK, both traces and every read exact against the model | `make startup-rtl-full` (failing) |
| Every `IRQ_STATUS` source raised by its own event and cleared, `irq` following `IRQ_ENABLE` | all 17 sources of the DFE build | `make test` (`top_irq_events`, `top_irq_overflow`, `top_irq_timing`) |
| Random power-up values in every register at Verilator seeds 1 to 3, both builds at 64 echo and 32 NEXT taps, every cause enabled from the first beat, zero cancellers, DFE and precoder with an FFE main tap of 1/4, mid cable (in the THP build with the partner precoding), 400 MBd, 1,536 beats | `IRQ_STATUS` and `IRQ_ENABLE` 0 after reset, `IRQ_STATUS` 0 at each of 12 reads through and past `SEC_FLUSH`, `irq` rising once, for `SWAP_DONE`, decisions, line-driver words, `irq` and reads exact against the model | `make test` (`top_random_init_irq`, `top_random_init_irq_seed2`, `top_random_init_irq_seed3`, `top_thp_random_init_irq`, `top_thp_random_init_irq_seed2`, `top_thp_random_init_irq_seed3`) |
| Timing loop at 100 ppm with a fading postcursor, unit closed loop, 400 MBd | lock after 7,698 symbols (bound 12,000) | `make test` (`timing_acquire_400`) |
| The same with the live first-precursor hold, which holds back the proportional step in EQUALIZE until the eye has been open for 4,096 decisions in a row while the integral term takes the frequency | lock after 12,767 symbols at 400 MBd, 12,408 at 200 MBd (bound 16,096) | `make test` (`timing_settle_400`, `timing_settle_200`) |
| Timing loop at 100 ppm, unit closed loop | lock 10,445 symbols after the loop starts at 400 MBd (0.37 codes rms), 7,059 at 200 MBd (0.44 codes rms), against bounds of 12,000 symbols and 2 codes rms | `make test` (`timing_drift_400`, `timing_drift_200`) |
| Far ends at 2,500 and 5,000 ppm, unit closed loop, both rates | no lock | `make test` (`timing_spin_2500_400`, `timing_spin_2500_200`, `timing_spin_5000_400`, `timing_spin_5000_200`) |
| Fresh acquisition at 100 ppm in TRACK, slave, 64 echo and 32 NEXT taps, `STATUS.LOCK` polled every 128 beats | lock 4,144 beats after the loop restarts at 400 MBd, 4,140 at 200 MBd | `make test` (`top_track_ppm_lock`, `top_track_ppm_200`) |
| THP build, the same from the mid-cable THP set and partner set | lock 4,144 beats after the loop restarts at 400 MBd and 4,140 at 200 MBd, sampling position within 1 code of 0, 0 symbol errors in 57,344 decisions after lock at either rate, traces exact against the model | `make test` (`top_thp_track_ppm_lock`, `top_thp_track_ppm_200`) |
| Diagnostics source: ready window, beat order, framing and progress under any ready pattern | proved, unbounded | `make formal` |
| Coefficient updates of the canceller groups, FFE and DFE, ingress trim and timing integrator: each result the exact value clipped to its width (for updates, coefficient plus or minus step and dither carry), the overflow event exactly when it clips; clip counters stop at 0xFFFF; sticky bits set the cycle after their event | proved, unbounded | `make formal` (`sec_saturation`) |
| Command unit at 8 echo taps: SWAP marks, SWAP_PENDING, CAPTURE and START act in their specified cycles | proved, unbounded | `make formal` (`sec_csr_ctl`) |
| Management transport with the register file and windows cut to free inputs, four-word regions, bursts up to 8: every command within the allowance taken and none beyond, answers in command order and of the command's kind (a read burst exactly burstcount beats, a write one response), no answer unless one is owed, at most 4 pending reads and 4 pending writes, write beats in order at their burst addresses | proved, unbounded (k-induction, depth 8, 57 s) | `make formal` (`sec_csr_mm_order` `prove`) |
| The same, and at most 10 cycles without an answer while one is owed | bounded, depth 12 | `make formal` (`sec_csr_mm_order` `bmc`) |
| The same under `reset_req`: reads taken under it answer SLAVEERROR with zero data and no write beat taken under it acts, waitrequest high except while a burst opened before `reset_req` is still open | proved, unbounded (k-induction, depth 8, 70 s) | `make formal` (`sec_csr_mm_drain` `prove`) |
| The same, and writes taken under `reset_req` answer SLAVEERROR, a write answered no earlier than its last beat acts | bounded, depth 12 | `make formal` (`sec_csr_mm_drain` `bmc`) |
| Swap in an 8-tap canceller chain, with and without the product register: during a wavefront the live bank changes only by each tap's own exchange, one exchange per tap, every output from one set | proved, unbounded | `make formal` (`sec_cancel_swap`) |
| Pair monitors (raw power, residual power, MSE) at every `MSE_CFG.LEAK`: each step lands A + ((x * 2^8 - A) >>> LEAK) exactly for any 39-bit average and 31-bit square, so no average wraps; MSE reads min(M >>> 8, 2^24 - 1); all are 0 after a clear | proved, unbounded | `make formal` (`sec_train_monitor`, one task per leak value) |
| Timing lock average: S + z - (S >>> 10) lands exactly | proved, unbounded | `make formal` (`sec_saturation` `timing`) |
| Every formal task on one core | 850 s beside the tests on a loaded machine | `make formal` |
| Mutant m073 (the rebuild's 200 MBd tail read from `history_next`) against the unchanged unit, two taps, one rate, no decision in the cycle after a 200 MBd decision | proved equivalent, unbounded (k-induction, depth 3) | `make mutants`, 152 s with the tree copy on a loaded machine |
| Mutant m071 (no claim of the cycle after a CAPTURE pulse) against the unchanged unit, DFE and THP builds, 16 echo taps | proved equivalent, unbounded (PDR, four tasks) | `make mutants`, 97 s with the tree copy |
| Snapshots whose capture acts while the line is quiet after a one-cycle `reset`, the first beat 6 to 30 cycles after it or 12 to 20 cycles before, FIRST mod 8 of 0 to 5 and 7, DFE build at 64 echo taps | j0 by the rule in all 12 captures (-29 for FIRST 59 with the first beat 6 cycles after the capture), packets exact against the model | `make test` (`top_diag_capture_reset`) |
| Snapshots around gaps of 2 to 21 cycles in CANCEL at 400 MBd, the capture acting in the gap or up to 15 cycles after the last beat before it, j0 on each of the first four reads after a gap and before it | j0 by the rule in all 30 captures and no assertion firing. Packets and reads are exact against the model apart from the words that echo updates decided from a gap's first cycle on leave undefined (79 packet words and 1,472 of 1,950 read words) | `make test` (`top_diag_capture_gap`) |
| Echo snapshot after the block's own CANCEL turn, mid cable, 200 MBd, full size | the 12, 31 and 46 m reflections at taps 26, 63 and 93 on every pair, equal to the NumPy estimate from the channel model (the check allows one tap) | `make test` (`top_diag_reflections_full`) |
| Adapting decisions, soft values and read-back coefficients against the model, full size | exact | `make test` (`top_adapt_400_full`) |
| Filtered canceller error, FFE taps 0.6, 1, 0.6, alternating echo tap errors | tap error norm x0.43 with filtering (bound below 0.5), x5.6 without (bound above 1.5) | `make test` (`model_filtered`) |
| THP build start-up and 16,000 TRACK beats on the mid cable at 400 MBd, FEXT adapting on the rebuilt partner sequence with 96.4 % of TRACK decisions seeing a wrapped aggressor: trace against the model, and the FEXT residual over the last 8,012 TRACK decisions against its bound from the float twin | exact; -28.2, -25.6, -26.8 and -26.4 dB against bounds of -25.4, -22.7, -23.7 and -23.7 dB | `make test` (`top_thp_fext_track`) |
| FEXT left by the least-squares set, long cable at 400 MBd (partner tap 1 of 1.44, 49.6 % of symbols wrapped), dB below the FEXT: rebuilt operand from lag 4 with tables on u (bit-accurate / twin), u at every lag, rebuilt operand from lag 4 only | -26.9 / -27.4, -26.4, -0.8 | `make test` (`thp_rebuild_residual`) |
| Mixed traffic back to back with the full allowance: 35 % single reads, 35 % single writes, 15 % read bursts and 15 % write bursts of 2 to 8 beats | 0.685 beats per cycle, printed with no bound (the test checks the order of the answers) | `make test` (`csr_mixed`) |
| Start-up from reset as master, 64 echo and 32 NEXT taps on responses cut to that span, 400,000 symbols, reset values, every check live: cancellation (model / float twin with the step table) | short 47.5 to 48.2 / 46.4 to 48.0 dB at 400 MBd and 47.9 to 48.6 / 46.1 to 47.3 at 200; mid 52.2 to 53.5 / 50.6 to 51.9 and 50.8 to 51.4 / 49.4 to 50.8; long 51.5 to 52.7 / 44.9 to 46.9 at 400 MBd and 53.0 to 53.8 / 50.4 to 52.9 at 200 (target 45 dB) | `make test` (`model_startup_<cable>_<rate>`, `model_startup_long_400` failing on its decisions) |
| The same start-ups: slicer SNR (model / twin / MMSE bound), symbol errors in the last 4,000 decisions | short 36.5 to 37.3 / 36.5 to 37.3 / 37.3 to 38.2 dB; mid 32.7 to 35.1 / 32.7 to 35.1 / 33.8 to 36.0 dB; long 200 MBd 30.7 to 31.6 / 30.7 to 31.5 / 31.7 to 32.5 dB, none wrong on these; long 400 MBd 24.4 to 25.0 / 24.2 to 24.8 / 26.5 to 27.3 dB with 0.28 to 0.30 of the decisions wrong in the model and 0.27 to 0.34 in the twin (limit 0.1) | `make test` (`model_startup_<cable>_<rate>`, `model_startup_long_400` failing on its decisions) |
| Start-up from reset at full size (320 echo and 128 NEXT taps, uncut responses), master, 400,000 symbols, nothing written but role and rate, every check live: cancellation per pair at 400,000 symbols (model / float twin with the exact step rule / the same with the quarter-bit rule / weighted least-squares bound) | short 40.4 to 41.6 / 41.5 to 42.8 / 41.2 to 42.4 / 47.0 to 47.7 dB at 400 MBd and 40.7 to 41.2 / 41.4 to 42.3 / 40.7 to 41.8 / 46.6 to 47.3 at 200; mid 43.6 to 44.8 / 44.0 to 45.8 / 44.3 to 45.4 / 51.2 to 51.9 and 43.4 / 43.5 to 44.4 / 44.0 to 44.6 / 49.9 to 50.5; long 200 MBd 45.1 to 46.2 / 45.5 to 47.0 / 45.2 to 46.7 / 52.5 to 53.3 (passes); long 400 MBd 37.4 to 37.9 / 37.1 to 39.9 / 36.7 to 39.8 / 53.2 to 53.9 with its PAM2 eye open (target 45 dB; the quarter-bit twin within 1 dB of the exact one on every pair) | `make startup-acceptance` (failing) |
| The same: cancellation at the end of CANCEL and of EQUALIZE (exact-rule twin / weighted bound), the CANCEL check's ratio in the exact-rule twin, slicer SNR (model / quarter-bit twin / MMSE bound), symbol errors from TRACK entry, TRACK entry | short 34.8 to 36.2 / 44.4 to 45.5 and 35.7 to 37.2 / 44.6 to 45.7 dB, ratio 30.7 to 32.2 dB, SNR 36.1 to 37.0 / 36.2 to 37.1 / 37.3 to 38.2 dB, 0 errors; mid 37.4 to 39.5 / 47.9 to 49.7 and 38.7 to 40.8 / 48.1 to 49.9, ratio 33.9 to 35.8, SNR 32.4 to 34.9 / 32.4 to 34.9 / 33.7 to 36.0, 0 to 1 errors; long 200 MBd 38.4 to 39.3 / 50.3 to 51.0 and 40.5 to 41.6 / 50.6 to 51.3, ratio 35.9 to 36.4, SNR 30.4 to 31.2 / 30.5 to 31.2 / 31.7 to 32.4, 11 to 34 errors; long 400 MBd 36.0 to 39.4 / 51.3 to 52.0 and 38.8 to 40.8 / 51.5 to 52.2, ratio 35.1 to 36.8, SNR 23.6 to 23.9 / 23.6 to 24.0 / 26.3 to 27.2, 78,952 to 83,475 errors (about 30 % of TRACK); every case in TRACK at symbol 246,280 | `make startup-acceptance` (failing) |
| THP build start-up from reset at full size, master, the partner precoding with our set from TRACK: cancellation per pair at 400,000 symbols (model / float twin with the exact step rule / the same with the quarter-bit rule / weighted least-squares bound) | short 40.6 to 41.2 / 41.1 to 42.4 / 41.3 to 42.6 / 46.9 to 47.6 dB at 400 MBd and 40.1 to 41.1 / 41.1 to 42.2 / 40.5 to 41.8 / 46.5 to 47.2 at 200; mid 43.6 to 45.0 / 44.3 to 46.0 / 44.2 to 45.6 / 51.1 to 51.9 and 43.1 to 43.8 / 43.7 to 44.3 / 43.7 to 44.6 / 49.9 to 50.4; long 200 MBd 45.3 to 45.9 / 46.0 to 47.1 / 44.9 to 46.4 / 52.4 to 53.3 (passes); long 400 MBd: the model's TRACK ends in `DIVERGE` (its MSE above the `MSE_DIV_THRESH` of 0.297 that the THP build then reset to, and the present 0.148 is lower still) and retrains twice, so its cancellers end cleared, while the twins reach 38.7 to 42.1 / 38.5 to 42.0 against a bound of 53.4 to 54.1 (target 45 dB) | `make startup-acceptance-thp` (failing) |
| The same: slicer SNR (model / float twin with the step table / MMSE bound), symbol errors from TRACK entry | short 36.2 to 37.0 / 36.0 to 36.9 / 37.3 to 38.2 dB at 400 MBd and 36.6 to 36.9 / 36.6 to 36.8 / 37.9 to 38.1 at 200, no errors; mid 32.4 to 33.4 / 32.3 to 33.4 / 33.7 to 34.6, 3 to 4 errors, and 33.8 to 34.7 / 33.8 to 34.6 / 35.2 to 36.0, 2 to 3; long 200 MBd 30.4 to 31.2 / 30.4 to 31.3 / 31.7 to 32.4, 10 to 24; long 400 MBd 22.4 to 23.8 in the model against 24.6 to 25.2 in the quarter-bit twin (26.3 to 27.2 MMSE), with about 14,000 to 24,000 of the twin's TRACK decisions wrong; every case in TRACK at symbol 254,472 | `make startup-acceptance-thp` (failing) |
| Raw echo over the ADC noise, weakest pair, with 10 dB of front-end echo rejection | short 32.5 and 32.1 dB, mid 36.6 and 35.6 dB, long 39.0 and 38.0 dB (400 and 200 MBd) | `python3 -m dv.model.bound` |
| Tracking from a loaded set as slave at 100 ppm, 64 echo and 32 NEXT taps | lock held, 0 symbol errors in 57,344 decisions (14,336 beats) after a settling time of 2,048 beats | `make test` (`top_track_ppm`) |
| Phase steps of +8, -8, +20 and -20 codes while tracking | 0 symbol errors after each step, the sampling position back within 2 codes of where it was | `make test` (`top_track_phase_step`) |
| Long run at 100 ppm with raised noise and a changing offset | lock held and `LOCK_LOST` clear in each of the eight intervals (four at +100 ppm, four at -50 ppm, the bit cleared between them), the FFE peak on its main tap and the first precursor at `FFE_HOLD` throughout, the sampling position within -2 to 2 codes, at most 27 symbol errors per pair in each interval of 8,192 decisions from the noise (bound 1 % per pair) | `make test` (`top_track_drift_long`) |
| Lock detector against a turning phase (1,500 and 2,000 ppm, following and slipping loops) | no lock | `make test` (`timing_spin_400`, `timing_spin_200`, `timing_slip_400`) |
| Full-size DFE and THP build structure (latches, initial values, loops, undriven and multiply driven nets) | clean | `make elab` |
| Line and branch coverage, DFE build (reduced DFE top tests outside `dv/slow_tests.txt` and every unit test), after its line and branch exclusions (dv/coverage/exclusions.txt, one in this build) | 1,277 of 1,277 lines, 750 of 752 branches | `make COVERAGE=1 test`, `make coverage` |
| Line and branch coverage, THP build (reduced THP top tests outside `dv/slow_tests.txt` and every unit test), after its line and branch exclusions (two in this build) | 1,359 of 1,359 lines, 796 of 798 branches | `make COVERAGE=1 test`, `make coverage` |
| Cover points of the test plan | 40 of 40 hit (32 by the DFE top tests, 31 by the THP top tests) | `make COVERAGE=1 test`, `make coverage` |
| Module ports toggled on every bit both ways | DFE 1,001 of 1,013, THP 1,013 of 1,039; the ports never toggled are listed with their reasons by `make coverage` | `make COVERAGE=1 test`, `make coverage` |
| A bad set swapped in while tracking, then the retrain at reset values, mid cable, 64 echo and 32 NEXT taps | `irq` with `DIVERGE` 4,202 beats after the swap (bound 20,000), TRACK again 250,224 beats after it (bound 400,000); MSE 0.041 to 0.051 after the retrain (bound 0.0583, the float twin's 0.039 to 0.052 at the same point plus 0.5 dB) and 0.039 to 0.044 on the good set, printed with no bound | `make test` (`top_bad_set_retrain`) |
| Slave start-up from reset values at 400 MBd, mid cable, 64 echo and 32 NEXT taps, then `CTRL.RATE` set to 200 MBd in TRACK with the stream stopped 64 cycles and the far end changing rate with us, retrain at reset values | TRACK 246,024 beats after the change (bound 400,000 symbols), every phase at its reset length, `STATUS.LOCK` read 15 beats into TRACK, no symbol error on any pair over the next 2,048 beats (bound 1 %), MSE 0.048 to 0.062 level squared, one `retrain_req`, trace exact against the model. The start-up before it reached TRACK at beat 246,025 and lock 30 beats later, with no error over 2,048 beats. The run took 493 s CPU on a loaded machine, and the simulation 341 s wall and 278 s CPU | `make test` (`top_rate_change_retrain`) |
| THP build, the same slave start-up and rate change, the testbench carrying the sets across EXCHANGE as software and the partner precoding nothing from the change until it has our new set | TRACK 254,216 beats after the change (bound 400,000 symbols), every phase at its reset length, `STATUS.LOCK` read 15 beats into TRACK, no symbol error on any pair over the next 2,048 beats (bound 1 %), MSE 0.039 to 0.048 level squared, one `retrain_req`, trace exact against the model, which follows `phase_code` up to the rate change and leaves the loop open from there. The start-up before it reached TRACK at beat 254,217 and lock 4,470 beats later, with no error over 2,048 beats. The run took 702 s CPU on a loaded machine, and the simulation 481 s wall and 418 s CPU | `make test` (`top_thp_rate_change_retrain`) |
| Rate changes in TRACK, each followed by a retrain with 4,096-beat phases, mid cable, 64 echo and 32 NEXT taps | `MSE_p` 1,000 beats into TRACK below the float twin's value on the same schedule plus 0.5 dB (bounds 10.26 level squared at 200 MBd and 14.86 at 400 MBd, twin 6.24 to 9.14 and 10.91 to 13.24), the monitor still holding the PAM2 errors of an EQUALIZE whose eye never opens | `make test` (`top_rate_change_short`, `top_rate_change_short_abrupt`), bounds from `python3 -m dv.model.retrain_bound` |
| THP build, tracking from the mid-cable THP set and partner set as slave at 100 ppm, 64 echo and 32 NEXT taps | lock held, 0 symbol errors in 57,344 decisions (14,336 beats) after a settling time of 2,048 beats | `make test` (`top_thp_track_ppm`) |
| THP build, phase steps of +8, -8 and +20 codes while tracking from the mid-cable set, 64 echo and 32 NEXT taps, then the retrain at reset values with `AUTO_RETRAIN` set | +8 and -8 back within 0.1 code on average with lock held and 0 symbol errors in 8,192 decisions; after +20 (past the detector's reach) `STATUS.LOCK` read 0 with `LOCK_LOST` 572 beats after the step (bound 4,096) and never 1 again in TRACK, `DIVERGE` and TRACK left 4,618 beats after it (MSE count, bound 36,864), one `retrain_req`, TRACK again 258,834 beats after the step (bound 400,000), lock read 4,420 beats into TRACK (bound 8,192), sampling position 0.80 codes on average and 0 symbol errors per pair in the 2,048 locked beats that follow (bound 1 %), trace exact against the model (312,745 decision beats); 175 s CPU with the model check on the plain build | `make test` (`top_thp_track_phase_step`) |
| THP build, a bad set swapped in while tracking, every start-up and divergence register at its reset value (`MSE_DIV_THRESH` 0.148 level squared), then the retrain through EXCHANGE | `irq` with `DIVERGE` 4,660 beats after the swap (bound 20,000), TRACK again 258,874 beats after it (bound 400,000), trace exact against the model; MSE 0.039 to 0.051 after the retrain (bound 0.0568, the float THP twin's 0.039 to 0.051 at the same point plus 0.5 dB) and 0.033 to 0.041 on the good set, printed with no bound | `make test` (`top_thp_bad_set_retrain`), bound from `python3 -m dv.model.retrain_bound` |
| THP build, clip bursts freezing adaptation for the hold-off and during receive swaps, SNR and clip counters, and the clip, cadence, ingress, canceller, FEXT, FFE, slicer and training feedback overflow sources | exact against the model, every check of the DFE tests met; the MSE over each run, clip bursts included, is printed with no bound (0.19 to 0.44 level squared in `top_thp_clip_adapt`, 0.045 to 0.147 in `top_thp_clip_swap`) | `make test` (`top_thp_clip_adapt`, `top_thp_clip_swap`, `top_thp_counters`, `top_thp_irq_overflow`) |
| A slave locked on the mid-cable set in TRACK whose far end turns to -2,500 ppm, divergence registers at their reset values, `AUTO_RETRAIN` set, 400 MBd, 64 echo and 32 NEXT taps | DFE build: `STATUS.LOCK` read 0 with `LOCK_LOST` 312 beats after the offset (bound 4,096; 104 when every closed eye counted) and never 1 again in TRACK, `DIVERGE` and TRACK left 4,456 beats after it (MSE count, bound 36,864), one `retrain_req` and TRACK again 16,915 beats after it, trace exact against the model. THP build: `STATUS.LOCK` read 0 520 beats after the offset and never 1 again in TRACK, TRACK left 4,664 beats after it (MSE count) and TRACK again 25,325 beats after it, trace exact against the model | `make test` (`top_track_lock_loss`, `top_thp_track_lock_loss`) |
| THP build, slave from the loaded long-cable set at 100 ppm, 400 MBd, `LOCK_MSE` and `MSE_DIV_THRESH` raised to 0x004C00 as software does for a long line, twice `LOCK_LIMIT` in TRACK | lock read 148 beats in (bound 8,192) and low 3 times on the way, no `DIVERGE`, still in TRACK after 65,536 beats, MSE 0.222 to 0.241 level squared at the end, trace exact against the model; slicer SNR over the last 34,374 decisions 25.80, 25.90, 25.47 and 25.56 dB against 25.81, 25.91, 25.47 and 25.57 dB in the float twin of its receiver (bound 0.5 dB), symbol errors in the last 34,339 decisions 2,042, 1,936, 2,602 and 2,427 against the twin's 2,042, 1,924, 2,596 and 2,395 | `make test` (`top_thp_track_long_400`) |
| THP build, the same line with every threshold at reset | `STATUS.LOCK` never read 1 once the pairs are selected, `DIVERGE` with `irq` and TRACK left 4,108 beats after the reset values are written (bound 6,144, `DIV_COUNT` plus 2^(LEAK + 1)), MSE 0.44 to 0.46 then, 541 of 8,192 decisions wrong in the first 2,048 beats, trace exact against the model | `make test` (`top_thp_track_long_400_reset`) |
| THP build, far end at 2,500 ppm, slave from the mid-cable THP set, reset divergence registers | no lock, the lost loop's MSE at 0.300 to 0.317 level squared, TRACK left by the MSE count 4,342 beats after the offset began (bound 40,960), trace exact against the model | `make test` (`top_thp_track_fast_2500_400`) |
| Far ends at 2,500 and 5,000 ppm, slave from a loaded set, reset divergence registers | no lock, `DIVERGE` and TRACK left for IDLE within 40,960 beats of the offset (4,194 at 400 MBd, 4,165 to 4,303 at 200 MBd, by the MSE count); MSE 0.32 to 0.40 level squared, printed | `make test` (`top_track_fast_2500_400`, `_2500_200`, `_5000_400`, `_5000_200`) |
| Lines that PAM16 decisions hold, slave from the loaded set at 100 ppm, every divergence and lock register at reset, 65,536 beats of TRACK | short and mid cables at 400 MBd and the long cable at 200 MBd in both builds: lock read 138 to 148 beats in and at every poll after, `LOCK_LOST` and `DIVERGE` never set; over the last 8,192 beats no symbol error on the short and mid cables, 1 to 4 per pair on the long one in the THP build and 13 to 38 per pair in the DFE build (bound 1 %); MSE 0.015 to 0.019 (short), 0.032 to 0.043 (mid) and 0.055 to 0.092 (long) level squared | `make test` (`top_track_hold_short_400`, `top_track_hold_mid_400`, `top_track_hold_long_200`, `top_thp_track_hold_short_400`, `top_thp_track_hold_mid_400`, `top_thp_track_long_200`) |
| Unaided slave start-up at reset lengths, 12-code phase step at EQUALIZE entry, mid cable, 400 MBd | lock read 148 beats into TRACK, 0 symbol errors in the last 8,192 decisions (2,048 beats); SNR 31.2 to 32.0 dB (32.6 to 33.5 before the settling rule), printed | `make test` (`top_track_step_unaided`) |
| Slave start-up with `FFE_HOLD` programmed from the mid-cable set and a phase step of the line in the first cycle of EQUALIZE, the set swapped in once in TRACK, 64 echo and 32 NEXT taps | MSE below `LOCK_MSE` 5,762 beats after the swap, lock read 4,144 beats after that, sampling position -0.05 codes on average, 0 symbol errors in the last 8,192 decisions (2,048 beats) | `make test` (`top_track_step_after_cancel`) |
| THP build, the same with the mid-cable THP set, a step of +12 codes, EXCHANGE passed with the testbench as software | the phase stays at 12 codes through EQUALIZE and EXCHANGE, some `MSE_p` still above `LOCK_MSE` 8,192 beats after the swap, then the loop walks on to 16 to 22 codes (19.2 on average) with no lock, 4,652 of 8,192 decisions wrong and MSE 0.30 to 0.33 level squared at the end (fails), trace exact against the model | `make test` (`top_thp_track_step_after_cancel`, known issue) |
| sec_ffe at full size, worst setup slack (earlier RTL) | +271.8 ps, 419,633 cells, 51,426.7 um2 | `make synth UNIT=sec_ffe` |
| sec_ffe at 8 taps and 3 precursors, worst setup slack | +398.4 ps, 114,795 cells, 14,205.0 um2 | `make synth UNIT=sec_ffe PARAMS="-set TAPS=8 -set PRE=3"` |
| sec_slicer at full size (DFE build), worst setup slack | +146.9 ps, 212,381 cells, 26,353.8 um2 | `make synth UNIT=sec_slicer` |
| sec_cancel_chain at full size (320 taps), worst setup slack | +907.5 ps, 365,462 cells, 45,794 um2 | `make synth UNIT=sec_cancel_chain` |
| sec_adapt at full size, worst setup slack (earlier RTL) | +209.0 ps, 349,298 cells, 41,247.1 um2 | `make synth UNIT=sec_adapt` |
| sec_train (DFE build), worst setup slack | +227.9 ps, 41,096 cells, 4,772.5 um2 | `make synth UNIT=sec_train` |
| sec_timing, worst setup slack | +593.8 ps, 9,889 cells, 1,196.2 um2 | `make synth UNIT=sec_timing` |
| sec_diag, worst setup slack | +1,587.0 ps, 45,955 cells, 6,016.5 um2 | `make synth UNIT=sec_diag` |
| sec_thp (precoder) at full size, worst setup slack | +436.5 ps, 143,078 cells, 17,302.8 um2 | `make synth UNIT=sec_thp` |
| sec_slicer in the THP build (modulo slicer and training feedback filter), full size, worst setup slack | +53.3 ps, 99,628 cells, 12,751.2 um2 | `make synth UNIT=sec_slicer PARAMS="-set THP=1"` |
| sec_adapt_group at full size (40 entries, P = 17) with dithered steps, worst setup slack | +905.8 ps, 24,640 cells, 2,856.7 um2 | `make synth UNIT=sec_adapt_group` |
| sec_adapt_group at full size with the step rule's scaled steps (RULE 1), worst setup slack | +542.7 ps, 30,811 cells, 3,504.9 um2 | `make synth UNIT=sec_adapt_group PARAMS="-set RULE=1"` |
| sec_adapt_step (the step rule of one victim pair), worst setup slack | +1,391.7 ps, 3,313 cells, 413.5 um2 | `make synth UNIT=sec_adapt_step` |
| sec_slicer_bank (one pair, 24 DFE taps) with dithered steps, worst setup slack | +303.8 ps, 44,565 cells, 5,660.8 um2 | `make synth UNIT=sec_slicer_bank` |
| sec_csr (DFE build), worst setup slack (earlier RTL; the layout run's synthesis on the present RTL gives 16,774 cells) | +1,111.5 ps, 16,693 cells, 2,260.7 um2 | `make synth UNIT=sec_csr` |
| sec_adapt at its layout sizes (one victim pair adapted), worst setup slack (earlier RTL) | not recorded, 24,341 cells after the synthesis step of an earlier layout run | `make pnr UNIT=sec_adapt` |
| sec_train at its layout sizes (three pair monitors), worst setup slack | +203.0 ps, 31,893 cells, 3,700.2 um2 | `make synth UNIT=sec_train PARAMS="-set ECHO_TAPS=16 -set MONITORS=3"` |
| sec_txhist, THP build, at its layout sizes (two precoder taps, one alignment bit, lags 0 to 15), worst setup slack | +900.6 ps, 30,126 cells, 3,615.6 um2 | `make synth UNIT=sec_txhist PARAMS="-set THP=1 -set SYM_W=10 -set ECHO_TAPS=16 -set NEXT_TAPS=8 -set THP_TAPS=2 -set ALIGN_BITS=1 -set LAG_BITS=4"` |
| sec_txhist, DFE build, at its layout sizes (lags 0 to 15), worst setup slack | +1,229.2 ps, 30,081 cells | `make synth UNIT=sec_txhist PARAMS="-set ECHO_TAPS=16 -set NEXT_TAPS=8 -set LAG_BITS=4"` |
| sec_ingress, worst setup slack | +1,073.0 ps, 11,919 cells, 1,548.4 um2 | `make synth UNIT=sec_ingress` |
| sec_txhist at full size, worst setup slack | +1,146.0 ps, 104,739 cells, 12,309.2 um2 (DFE build) | `make synth UNIT=sec_txhist` |
| sec_fext at 6 taps, worst setup slack | +757.7 ps, 81,558 cells, 11,280.4 um2 | `make synth UNIT=sec_fext PARAMS="-set TAPS=6"` |
| sec_fext at 4 taps, its smallest legal size, worst setup slack | +877.5 ps, 57,788 cells, 8,213.4 um2 | `make synth UNIT=sec_fext PARAMS="-set TAPS=4 -set SWAP_SPAN=24"` |
| sec_fext at full size (16 taps), worst setup slack | +509.1 ps, 207,865 cells, 27,265 um2 | `make synth UNIT=sec_fext` |
| sec_fext_rebuild (the partner precoder recursion of the THP build) at full size, worst setup slack | +516.1 ps, 118,196 cells, 14,112.5 um2 | `make synth UNIT=sec_fext_rebuild` |
| sec_train_fb (the training feedback filter of one pair) at full size, worst setup slack | +875.5 ps, 20,323 cells, 2,642.4 um2 | `make synth UNIT=sec_train_fb` |
| sec_slicer_bank at its layout size (8 DFE taps), worst setup slack | +543.6 ps, 23,591 cells, 3,030.2 um2 | `make synth UNIT=sec_slicer_bank PARAMS="-set DFE_TAPS=8"` |
| sec_replica at its layout size (two chains of 8 taps), worst setup slack | +1,075.2 ps, 18,115 cells, 2,312.1 um2 | `make synth UNIT=sec_replica PARAMS="-set CHAINS=2 -set TAPS=8 -set SWAP_SPAN=24"` |
| sec_ffe at its layout size (four pairs of two taps, one precursor), DFE build, worst setup slack | +481.8 ps, 36,800 cells, 4,678.1 um2 | `make synth UNIT=sec_ffe PARAMS="-set TAPS=2 -set PRE=1 -set SWAP_SPAN=24 -set FLUSH=208"` |
| sec_ffe at its layout size with the THP build's replica widths, worst setup slack | +458.0 ps, 37,844 cells, 4,806.2 um2 | `make synth UNIT=sec_ffe PARAMS="-set TAPS=2 -set PRE=1 -set SWAP_SPAN=24 -set FLUSH=208 -set REPLICA_FRAC=16 -set ECHO_W=36 -set NEXT_W=35 -set REPLICA_W=38"` |
| Whole block, THP build, place-and-route sizes, worst setup slack (earlier RTL, not yet synthesized on the present one) | +132.9 ps, 1,091,035 cells, 136,175.4 um2 (a modulo slicer level register to the training feedback filter's `trained2_reg`), 1 h 10 min and 4.7 GB with the DFE build's synthesis, a unit synthesis, a layout and a test build beside it | `make synth-top BUILD_KIND=thp` |
| Whole block, DFE build, place-and-route sizes, worst setup slack (earlier RTL, before the sec_csr mends of the armed swap) | +373.0 ps, 687,731 cells, 87,642.1 um2 (a management register of sec_csr to a pair monitor's `res_power` in sec_train), 39 min with a layout and test builds beside it | `make synth-top` |

Synthesis times data paths only, before placement, because the reset net has
no buffer tree until CTS.

`make pnr` lays the block out unit by unit on ASAP7, each unit at the sizes in
the table of `syn/pnr.mk` from the one `syn/config.mk` and `syn/constraint.sdc`,
at 2.5 ns with the slow (WC) and fast (BC) corners. `reset` comes from the
block's own port through a tree that spans the block, so the SDC gives it
1,000 ps of input delay (the 500 ps of any port plus 500 ps for that tree)
and each unit keeps the rest of the cycle for its own tree. Every layout below
has every net routed and no router DRC violation.

The first table holds the layouts of the present RTL under the present SDC.
sec_slicer_lane has changed since its run in comments only.

| Unit (sizes) | Cells | Area um2 | Utilization | Setup slack WC / BC | Hold slack WC / BC |
| --- | --- | --- | --- | --- | --- |
| sec_csr (the management slave, register file, coefficient windows and swap control) | 16,774 | 2,422 | 54 % | +862.8 / +1,274.7 ps | +29.5 / +28.4 ps |
| sec_fext_rebuild (`TAPS=4`, the partner precoder recursion of the THP build with its carry-save tail) | 18,016 | 2,243 | 51 % | +636.4 / +1,383.1 ps | +31.8 / +50.9 ps |
| sec_train_fb (the training feedback filter of one pair at its 24 taps, THP build) | 20,323 | 2,644 | 50 % | +582.9 / +1,274.4 ps | +33.3 / +33.4 ps |
| sec_slicer_bank (`DFE_TAPS=8`, the DFE coefficient banks, level tables and tail of one slicer pair) | 23,591 | 3,081 | 51 % | +173.4 / +897.2 ps | +36.8 / +39.5 ps |
| sec_fext_victim_rebuilt (`TAPS=6 REBUILT=1 LEVEL_W=13 CHAIN_W=26 SUM_W=30`, the FEXT paths into one pair as the THP build instantiates them) | 32,129 | 4,160 | 51 % | +702.6 / +1,420.8 ps | +51.2 / +38.2 ps |
| sec_diag (`ECHO_TAPS=16`, the echo snapshot capture and packet source) | 5,486 | 824 | 53 % | +1,273.8 / +1,405.9 ps | +15.2 / +38.0 ps |
| sec_timing (the timing loop and lock detector) | 9,889 | 1,215 | 51 % | +517.3 / +1,049.1 ps | +20.7 / +32.6 ps |
| sec_slicer_modulo (the modulo slicer pipeline of one pair, THP build, placed at 45 % for its 2,008 pins) | 9,644 | 1,143 | 49 % | +84.4 / +1,114.1 ps | +35.5 / +34.6 ps |
| sec_ingress (trim, clip detection and bulk delay of the four pairs) | 11,919 | 1,590 | 52 % | +1,127.3 / +1,417.2 ps | +23.9 / +44.3 ps |
| sec_slicer_lane (the slicer pipeline of one pair with the DFE tap-1 loop) | 13,458 | 1,541 | 39 % | +542.7 / +1,302.2 ps | +43.0 / +31.8 ps |
| sec_cancel_chain (`TAPS=16 SWAP_SPAN=24`, one echo or NEXT chain with the full per-tap structure) | 19,439 | 2,476 | 51 % | +561.1 / +1,421.9 ps | +35.9 / +35.2 ps |
| sec_thp (`TAPS=4`, the precoder loop and carry-save tail) | 23,679 | 2,935 | 50 % | +429.0 / +1,257.8 ps | +20.7 / +33.6 ps |
| sec_txhist, DFE build (`ECHO_TAPS=16 NEXT_TAPS=8 LAG_BITS=4`, the transmit history and regressor reads) | 30,081 | 3,207 | 49 % | +780.5 / +1,186.5 ps | +47.5 / +50.8 ps |
| sec_fext_victim (`TAPS=6`, the FEXT paths into one pair) | 21,146 | 2,974 | 53 % | +799.9 / +1,445.5 ps | +34.6 / +40.7 ps |
| sec_ffe_pair (`TAPS=10 PRE=8`, one pair of the FFE: the 8 precursors, the main tap and one postcursor) | 35,074 | 4,332 | 51 % | +416.0 / +1,306.0 ps | +48.8 / +27.6 ps |
| sec_train (`ECHO_TAPS=16 MONITORS=3`, the start-up sequencer with three pair monitors) | 31,893 | 3,759 | 51 % | +69.0 / +838.9 ps | +40.0 / +31.3 ps |

The two rows below were laid out with the reset budget on the RTL before
their units' last change and have not been run again: sec_adapt brings out
the decision marks that sec_diag counts, and the precoder inside the THP
build's sec_txhist stores a shadow write in the cycle it arrives.

| Unit (sizes) | Cells | Area um2 | Utilization | Setup slack WC / BC | Hold slack WC / BC |
| --- | --- | --- | --- | --- | --- |
| sec_adapt (`VICTIMS=1` at the sizes above, the updates of one victim pair with its step rule, placed at 20 % for its 4,565 pins) | 24,155 | 3,215 | 22 % | +658.5 / +834.5 ps | +40.3 / +29.5 ps |
| sec_txhist, THP build (`THP=1 SYM_W=10 ECHO_TAPS=16 NEXT_TAPS=8 THP_TAPS=2 ALIGN_BITS=1 LAG_BITS=4`, the transmit history with a two-tap precoder) | 30,325 | 3,708 | 51 % | +583.5 / +1,263.6 ps | +50.0 / +32.6 ps |

The runs below place the logic that sec_replica and sec_ffe hold around
their units and have not yet been laid out. Their synthesis figures are in
Measured results.

| Unit (sizes) | Cells | Area um2 | Utilization | Setup slack WC / BC | Hold slack WC / BC |
| --- | --- | --- | --- | --- | --- |
| sec_replica (`CHAINS=2 TAPS=8 SWAP_SPAN=24`, the swap decode and read-back merge of the canceller with two chains) | not yet laid out | | | | |
| sec_ffe, DFE build (`TAPS=2 PRE=1 SWAP_SPAN=24 FLUSH=208`, the replica tree, residual saturation, valid pipeline, swap wavefront, read bus and overflow event with four two-tap pairs) | not yet laid out | | | | |
| sec_ffe, THP build (the same with `REPLICA_FRAC=16 ECHO_W=36 NEXT_W=35 REPLICA_W=38`) | not yet laid out | | | | |

| Gate-level check | Result | Measured by |
| --- | --- | --- |
| The synthesized DFE build at the layout sizes (earlier RTL, before the sec_csr mends of the armed swap), started from X in Icarus, with both streams running and every interrupt cause enabled | passes: every control output known and `irq` low for 415 cycles after reset; the ID read and the `IRQ_ENABLE` write answered OKAY. The netlist before the slicer held its first decisions failed, with `irq` unknown from cycle 232 | `make pnr` (`pnr-gate`) |
| An earlier netlist of the DFE build in Icarus on the ASAP7 cell models, flip-flops at random power-up values, frozen mid-cable case at 400 MBd | 2,252 decision beats, none unknown past the flush; 2,036 decision values and 2,261 line-driver words exact against the model; 7,949 s of simulation on a loaded machine. The netlist was synthesized before the THP build's FEXT rebuild was wired, a change made under the THP parameter only. The layout-size cancellers leave 1,109 of 8,144 decisions wrong, in the model and the netlist alike | `make pnr` (`pnr-gate-top`) |

The reset run above is on the present RTL. The frozen-case run predates the
slicer's hold of its first decisions after reset, the acquisition retries,
the `ACQ_TRY` register and the lock and divergence resets of 0.148 level
squared, which change the DFE build too, and has not been repeated on the
present RTL.

The whole block is synthesized at the place-and-route sizes kept in
`syn/pnr.mk`: 16 echo taps, 8 NEXT taps, 6 FEXT taps, 12 FFE taps with the
full 8 precursors, and 8 DFE taps. These sizes still give every update group
at least one tap, the FFE three postcursors and the DFE four tail taps past
its table, and they keep the 8-symbol latency, which depends on the FFE
precursor count. The unit tests run the adaptation at the same echo, NEXT and
FEXT sizes. The whole-block runs keep the THP precoder's 24 taps.
`make synth-top` puts the DFE build into `build/synth/sec_top_dfe/` and
`make synth-top BUILD_KIND=thp` the THP build into `build/synth/sec_top_thp/`.

## Known issues

Each failing test below is listed in `dv/known_failures.txt` and runs in
`make test` without failing it.

- The full-size start-up misses 45 dB of cancellation on every case but
  the long cable at 200 MBd, in both builds. The misses at 400,000 symbols,
  each as model / float twin with the exact step rule / weighted
  least-squares bound, are:

  | Case | DFE build (`make startup-acceptance`) | THP build (`make startup-acceptance-thp`) |
  | --- | --- | --- |
  | short, 400 MBd | 40.4 to 41.6 / 41.5 to 42.8 / 47.0 to 47.7 dB | 40.6 to 41.2 / 41.1 to 42.4 / 46.9 to 47.6 dB |
  | short, 200 MBd | 40.7 to 41.2 / 41.4 to 42.3 / 46.6 to 47.3 dB | 40.1 to 41.1 / 41.1 to 42.2 / 46.5 to 47.2 dB |
  | mid, 400 MBd | 43.6 to 44.8 / 44.0 to 45.8 / 51.2 to 51.9 dB | 43.6 to 45.0 / 44.3 to 46.0 / 51.1 to 51.9 dB |
  | mid, 200 MBd | 43.4 / 43.5 to 44.4 / 49.9 to 50.5 dB | 43.1 to 43.8 / 43.7 to 44.3 / 49.9 to 50.4 dB |
  | long, 400 MBd | 37.4 to 37.9 / 37.1 to 39.9 / 53.2 to 53.9 dB, 30 % of TRACK decisions wrong | model ends in `DIVERGE` and retrains twice; twin 38.7 to 42.1, bound 53.4 to 54.1 dB; SNR 22.4 to 23.8 dB against 24.6 to 25.2 in the twin |

  The RTL at full size, mid cable at 400 MBd, reaches 42.1 to 43.9 dB on
  the master and 40.5 to 43.1 on the slave about 300,000 symbols in
  (`make startup-rtl-full`). Every other case keeps its SNR within 0.5 dB of
  the twin. The echo and NEXT steps now follow the weighted
  least-squares rate (`STEP_RULE`), and the reset `FFE_INIT` of 0.25 opens
  the PAM2 eye of the long cable at 400 MBd, where the old 0.156 let the
  first DFE tap run away. The model gains up to about 1 dB over the step
  table on the other cases. The float twin that runs the exact rule per update
  from a cold start reaches only 41.4 to 42.8 dB on the short cable, 43.5 to
  45.8 on the mid cable and 37.1 to 39.9 on the long cable at 400 MBd, so
  those misses are the structure's limit and not the rule's. From cold no
  step removes more than about 1/8,847 of the excess power per symbol, so
  CANCEL ends at 35 to 39 dB, and afterwards the filtered slicer error,
  referred to the canceller input, is two to three times the ADC noise, so
  a TRACK symbol is worth about 0.4 of a CANCEL symbol. The testbench's ADC
  noise is uniform, on which sign-error LMS loses about 4.8 dB to least
  squares instead of the 2 dB of a Gaussian error. On the long cable at
  400 MBd about 30 % of the PAM16 decisions in TRACK are wrong (DFE error
  propagation, below), and a wrong decision's error still lies within one
  level, so the rule weights TRACK as if it were clean and TRACK gives back
  part of what EQUALIZE reached. The bound printed beside each figure counts
  the cold transient as averaging time and leaves out the loss of sign-error
  LMS, so it is the looser of the two. Of the reduced-size start-ups only
  `model_startup_long_400` fails. The THP build's full-size figures under
  Measured results come from `make startup-acceptance-thp`. The RTL's own
  figure at full size comes from the linked mid-cable run at 400 MBd
  (`make startup-rtl-full`): 42.1 to 43.9 dB on the master and 40.5 to
  43.1 dB on the slave, read 50,000 to 78,160 beats into TRACK, where the
  model's master reaches 41.5 to 42.2 dB at 300,000 symbols. No other cable
  or rate has been run at full size in the RTL.
- With the echo set from our own transmit level through 10 dB of front-end
  rejection, the frozen MMSE set of the long cable at 400 MBd measures 25.20
  dB against its 26.34 dB prediction, with 5,258 of 29,920 decisions wrong
  (`model_mmse_long_400`). The other five cases measure 0.1 to 0.5 dB above
  their predictions with no decision wrong: short 37.76 and 37.96 dB against
  37.33 and 37.88 dB at 400 and 200 MBd, mid 34.05 and 35.70 dB against
  33.67 and 35.17 dB, and long 31.89 dB against 31.68 dB at 200 MBd
  (`model_mmse_<cable>_<rate>`).
- Two linked ports from reset values with only role and rate written reach
  TRACK and match the model on the short and mid cables at both rates and on
  the long cable at 200 MBd, in both builds. On the long cable at 400 MBd
  the slave's settling wait acquires on its open eyes, and with no offset
  its phase moves 50 codes (52 in the THP build) through EQUALIZE. The slave
  passes its check (MSE 0.15 to 0.21 level squared), but its transmit clock
  moves with it and the master's FFE does not follow (MSE 4.7 to 5.6
  against 0.75), so the master fails EQUALIZE, the testbench's PCS takes
  the slave along, and most decisions of both ports are wrong
  (`top_link_long_400`, `top_link_thp_long_400`). Before the acquisition
  the slave's phase did not move there and the slave failed its check. The
  full-size
  `top_link_mid_400_full` reaches TRACK on both ports at beat 246,281 with
  the slave locked 158 beats in, 0 of 8,192 master and 1 of 8,192 slave
  decisions wrong in the last 2,048 beats, both traces exact against the
  model.
- The master has no receive phase of its own yet. In a loop-timed link the
  slave's loop picks its own phase, and the cable's round trip then fixes
  where the master samples the slave's symbols, while the master's
  `phase_code` holds `PHASE_CFG.MASTER_CODE`. A symbol-spaced FFE on the
  short cable at 400 MBd reaches 37.5 dB of MMSE SNR at the best phase and
  28.1 dB at the worst, where the MMSE set's MSE (0.131 level squared) is
  barely under `MSE_DIV_THRESH` (0.148). With the round trip set so that
  the master samples at the worst phase (`top_link_trip_worst`), both
  ports reach TRACK, but the master's MSE count raises `DIVERGE` about
  4,120 beats in and the link restarts. In the sweep on that cable the
  master fails at phases 49 and 65 (29.7 and 28.8 dB) and passes at 33 and
  81 (31.7 and 31.4 dB, up to 8 wrong decisions of 2,048 per pair). On
  the mid cable at 400 MBd it fails at phases 48, 64 and 80 (28.4, 29.3
  and 31.2 dB), the last in TRACK with 21 wrong decisions of 2,048 on one
  pair. The THP build fails the same way on the short cable at phase 69
  (29.4 dB) and trains clean at phase 85 (32.0 dB). Every trace checked
  matches the model. The linked testbench already moves the
  master's ADC phase alone with its `phase_code`, so these tests will judge
  a master receive phase once the RTL has one. Its echo and NEXT responses
  are symbol-spaced, though, and do not follow that phase, so a master
  whose phase moves in a start-up will see its cancellers undisturbed.
- The start-up is not yet loop-timed. The slave still acquires in
  EQUALIZE while the master adapts on its signal, and the master has no
  receive phase of its own, so a link whose round trip leaves the master
  at a poor fraction of a symbol fails (`top_link_trip_worst`, see the
  sweep above), and so do the half-symbol-late and long-cable links. The
  acquisition retries are built for the acquisition turn the start-up
  needs, and run inside EQUALIZE until it exists. They do not yet catch the
  half-symbol-late runaway (`top_link_late`, `top_link_thp_late`, no retry
  taken), because that phase moves on the integral term during the
  settling wait, which the move rule leaves out so that a clock offset
  never causes a retry, and the deadline that would catch it resets to 0.
  At `ACQ_TRY.LIMIT` 20,480 the single-port slave start-up on the mid cable
  at 400 MBd (`top_startup_mid_400`) had not settled when the deadline
  came, retried twice and then ran away, so no deadline that lets two
  attempts fit into the reset `EQUALIZE_LEN` is safe in today's EQUALIZE.
  A retry on the PAM2 MSE is not built, because no MSE point has been shown
  to tell a slave 40 to 56 codes late from every good case.
  In `make test` only `top_retry_dfe_dither` takes retries through the
  whole block (ten, with a dithered DFE step), and it fails on the dither
  words of the updates that a retry drops (below). The receive equalizers'
  clear on a retry was otherwise checked against the model in one start-up
  run with the deadline at 20,480, whose trace matched through both
  retries.
- Float runs of the planned loop-timed turns (`python3 -m dv.model.turns`,
  16 start phases, 0 and ±100 ppm) show two faults the turns must still
  answer. No start phase of the long cable at 400 MBd locks in the
  acquisition turn, because its best-phase MMSE SNR (26.0 to 28.0 dB)
  leaves the error above the reset `LOCK_MSE`, so a lock check at the end of
  that turn would fail the line before TRACK. And 3 of 240 runs on the
  other lines did not lock in two attempts of a 131,072-symbol turn with a
  49,152-decision deadline (mid cable at 400 MBd from code 72, long cable
  at 200 MBd from codes 56 and 80). The master's loop on the slave's PAM2
  settles 10 to 30 codes late of the MMSE best phase, up to 4.9 dB below
  it on the short cable. These are float figures, and lock in them waits
  on the FFE's fine gears, which the bit-accurate FFE may reach up to
  about 16,000 symbols sooner or later.
- With the reset `FFE_HOLD` a slave holds back its proportional step in
  EQUALIZE until the eye has been open for 4,096 decisions in a row (its
  integral term already follows a frequency offset), and its first
  precursor is held from the first decision the loop takes. Starts 33 codes
  earlier than usual now train clean in both builds (`top_link_early`,
  `top_link_thp_early`, `top_link_early_200`), and so do the linked THP
  restarts after a late arm or a START while armed, which begin 33 codes
  earlier than their first start-up (`top_link_thp_late_arm`,
  `top_link_thp_retrain_armed`). A slave that starts half a symbol late
  (`top_link_late`) fails its start-up checks and restarts, where before the
  rule it reached TRACK and lost lock. The rule's cost shows with a
  frequency offset: in the timing unit's closed loop at 100 ppm from the
  start of EQUALIZE the integral term follows the offset during the wait,
  and lock comes 12,767 symbols after the loop starts at 400 MBd and 12,408
  at 200 MBd, against 7,698 and 7,560 without the wait (`timing_settle_400`,
  `timing_settle_200`).
  Tests that program `FFE_HOLD.VALUE`, such as the loaded-set tracking
  tests, do not wait.
- Before the settling wait's acquisition, the start-phase sweep (`make
  link-sweep`) was run on the mid cable at 400 MBd only, for 14 of its 16 offsets in each
  build (not 56 codes early, nor 0 in the DFE build or 56 codes late in the
  THP build), and not at 200 MBd. Both traces of every case checked match
  the model, and the model checks of the cases 40 codes either way and 56
  codes late were not finished. Starts from 24 codes early to 24 codes late
  pass in both builds, and the THP build passes 32 codes either way too. In
  the DFE build the worst pair has 23 wrong decisions in 2,048 at 32 codes
  early (master) and 21 at 32 codes late (slave), just above the 1 %
  bound. The DFE master gets up to 70 wrong per pair at 40 codes early and
  up to 629 at 48 codes early, and the THP master up to 31 at 40 codes
  early and 136 at 48. Late starts hurt the slave: at 40 codes late in the
  DFE build it loses lock 454 beats into TRACK, at 48 and 56 codes late it
  never locks (385 to 494 and 810 to 1,023 wrong per pair), and the THP slave gets up to 26 wrong per pair at 40
  codes late and 46 to 101 at 48. The start offsets have not been swept
  since the acquisition. Half a symbol late (`top_link_late`, `top_link_thp_late`,
  run with a 400,000-beat limit) the acquisition now takes the open PAM2
  eyes at that phase, whose detector average does not point to the best
  phase, and the slave's phase runs away in EQUALIZE (385 codes by cycle
  237,528 in the DFE build and 221,511 in the THP build), where the
  testbench's phase guard stops the run. Before the acquisition both ports
  entered TRACK there, and the DFE slave never locked (sampling at 58
  codes, 369 to 658 of 2,048 decisions per pair wrong) while the THP slave
  had 34 and 33 of 2,048 wrong on two pairs.
- `FFE_HOLD.DRIFT` (reset 0) lets the held first precursor step toward
  `FFE_HOLD.RATIO` (reset -16/128) times the main tap while the loop is
  locked, and the loop follows it to the cable's best phase. With it set, a
  slave that starts half a symbol late moves 55 codes and trains with no
  wrong decision, but the move comes late in EQUALIZE and its transmit
  clock moves with it. The master's FFE, in its finest gears by then,
  cannot follow (MSE 2.4 to 2.9 level squared in the DFE build, 1.5 to 1.9
  in the THP build, against 0.75), so the master fails its EQUALIZE check
  and the link does not reach TRACK within 400,000 beats
  (`top_link_late_drift`, `top_link_thp_late_drift`, measured before the
  settling wait's acquisition, which now makes both runs fail earlier as
  `top_link_late` does). DRIFT therefore
  resets to 0. The reset ratio suits the mid cable and the long cable at
  200 MBd but not the short cable, as Which classes run in the
  specification explains. A late start needs the move to finish while the
  partner is still equalizing, or a partner that re-equalizes after it.
- A slave 100 ppm from its partner from reset takes the frequency while the
  settling wait holds its phase, because its free FFE lags the sliding phase
  and the detector average on the open eyes points the way the loop must
  turn. This is shown on the mid cable at both rates in both builds and on
  the short cable at 400 MBd in the DFE build (run once, not in `make
  test`). The long cable and the short cable at 200 MBd have not been run
  with an offset from reset.
- From the loaded long-cable set at 400 MBd and 100 ppm the DFE build's
  slave does not lock, its MSE climbs to 0.51 to 0.68 level squared with
  12,251 of 32,768 decisions wrong in the last 8,192 beats, and the MSE count
  ends TRACK after 4,224 beats (`top_track_long_400`). At the reset
  thresholds this is what the specification now asks of that line, and the
  test, which still expects the line to be held, stays on the failing list.
  The figures
  point to PAM16 error propagation through the DFE at that cable's SNR
  (`python3 -m dv.model.mmse`, 16,000 symbols). The cable's MMSE set
  predicts 26.34 dB on its worst pair (27.10, 27.17, 26.34 and 26.47 dB).
  Frozen, at its own phase and with no offset, it measures 25.30 dB in the
  bit-accurate model with 10,382 of 61,920 decisions wrong (16.8 %), and
  the float twin gets 9,774 wrong. Fed
  the symbols that were sent instead of its own decisions, the twin gets
  only 903 wrong (1.5 %, 26.7 dB), which is what PAM16 makes at that SNR. So
  one decision in six is wrong before anything adapts, and the equalizers
  and the timing detector, both driven by decisions, work from them. The
  start-up from reset shows the same (`model_startup_long_400`). The long
  cable at 200 MBd predicts 31.68 dB and makes no error in the same runs. Even with
  correct feedback the line would miss a 1 % limit, so no set of this
  structure holds it. The test has not been rerun with the loop or the
  adaptation held, to split their shares of the climb.
- FEXT on the rebuilt partner sequence is checked at the top on the mid
  cable only (`top_thp_fext_track`). On the long cable at 400 MBd the THP
  start-up reaches TRACK with the equalizers settled on wrong decisions, as
  in the model's own long-cable start-up, so `top_thp_fext_track_long` fails
  its symbol-error check although its trace matches the model.
- The management port's stall bound (an answer within 10 cycles while one
  is owed), the SLAVEERROR of writes taken under `reset_req` and the rule
  that a write is answered no earlier than its last beat acts are proved to
  depth 12 only. The rest of the transport's order and drain is proved
  unbounded, but with these rules added the induction step of the order
  harness fails, on the write rule at depth 8 and on the stall bound at
  depth 12, so the harness invariants do not yet cover a write between its
  last beat and its answer, or how long an owed answer waits. The squares
  that feed the pair monitors are left out of the monitors' proof, because
  comparing the multipliers does not finish, and rest on the 16-bit operand
  width. The diagnostics packet bound of 7 x (n + 1) cycles with ready held
  high is derived from the proved stall bound and checked in simulation
  only.
- The diagnostics tests require a beat after two cycles of ready, but never
  a beat whose only ready came two cycles before. A source that loads on the
  current ready alone, and so leaves the allowance cycle unused, passes
  `diag_unit_400`. The specification allows such a source, so it is not a
  mutant row.
- The branch that holds sec_train's beat position at its maximum needs
  4,194,303 beats in one phase, which no test runs, and counts as a miss.
  Verilator's line coverage counts procedural code only, so continuous
  assignments are seen only through the port toggle figure.
- sec_adapt is laid out with one victim pair, because with the step rule
  two pairs synthesize to 42,072 cells, over the 40,000-cell limit
  (`make synth UNIT=sec_adapt PARAMS="-set ECHO_TAPS=16 -set NEXT_TAPS=8
  -set FEXT_TAPS=6 -set FFE_TAPS=12 -set FFE_PRE=8 -set DFE_TAPS=8 -set
  VICTIMS=2"`, on earlier RTL). Its
  4,565 pins need a die perimeter of 438 um, so it is placed at 20 %
  utilization. sec_slicer_modulo, whose 2,008 pins stopped its first rerun
  the same way, is placed at 45 %. sec_ffe_pair is laid out at 10 taps,
  because 12 taps synthesize to 41,295 cells (`make synth UNIT=sec_ffe_pair
  PARAMS="-set TAPS=12 -set PRE=8"`, on earlier RTL). The first sec_csr run
  and an earlier DFE sec_txhist run at all six lag bits (39,925 cells,
  `make synth UNIT=sec_txhist PARAMS="-set ECHO_TAPS=16 -set NEXT_TAPS=8"`)
  were killed in detailed routing when the machine ran out of memory with
  other jobs beside it. The sec_txhist router had reached 11 GB in that
  `make pnr UNIT=sec_txhist`, which no target repeats now that its layout
  takes `LAG_BITS=4`.
- The THP build runs at the top level at reduced size (64 echo and 32 NEXT
  taps), apart from one frozen mid-cable run at 400 MBd at full size
  (`top_thp_frozen_mid_400_full`). The reflection snapshot
  (`top_diag_reflections_full`), far ends the loop cannot follow
  (`top_track_fast_*`, of which the THP build runs 2,500 ppm at 400 MBd)
  and the long noisy drift run (`top_track_drift_long`) are exercised at
  the top level in the DFE build alone.
- In TRACK a closed eye restarts the lock wait only from the third in a
  row, so a lone decision past the detector's gate of two levels, which
  closes two eyes, no longer drops `STATUS.LOCK` on a healthy noisy line
  (`top_track_hold_long_200`, whose 12 such decisions dropped lock 10 times
  when every closed eye counted). The eye term then no longer refuses every
  loop that cannot follow its far end. At 2,500 or 5,000 ppm at 200 MBd
  such a loop passed whole waits without a run of three and claimed lock,
  with its MSE at 0.32 to 0.36 level squared, when `LOCK_MSE` was 0.5. At
  the reset `LOCK_MSE` of 0.148 the MSE term refuses it, and because
  `MSE_DIV_THRESH` resets to the same value the MSE count ends such a TRACK
  4,165 to 4,303 beats after the offset (`top_track_fast_2500_200`,
  `top_track_fast_5000_200`). No run keeps such a loop in TRACK longer with
  the divergence count off, and software that raises `LOCK_MSE` toward
  0.27 level squared leaves it to the eye term alone.
- In the THP build's full-size start-up on the long cable at 400 MBd the
  PAM2 eye now opens, but the model's TRACK MSE (SNR 22.4 to 23.8 dB) sat
  above the `MSE_DIV_THRESH` of 0.297 level squared that the build then
  reset to, so TRACK ended in `DIVERGE` and the start-up retrained twice
  within 400,000 symbols (`make startup-acceptance-thp`, not rerun at the
  present 0.148, which is lower still). The float twins there reach 38.5 to 42.1
  dB of cancellation and an SNR of 24.6 to 25.2 dB against an MMSE bound of
  26.3 to 27.2 dB, so that case misses both targets in the twin as well.
- `LOCK_MSE` and `MSE_DIV_THRESH` reset to 0.148 level squared in both
  builds, between the lines that PAM16 decisions hold (0.015 to 0.092 in
  the long holds, and at most 0.109 in the model's monitors when the trace
  of `make test-top_track_hold_long_200` is replayed, a figure the check
  does not print) and lost loops, wrong sets and far ends the loop
  cannot follow (0.27 and up). The long cable at 400 MBd is therefore out of
  reach at reset values in both builds: TRACK ends by divergence with `irq`
  (4,108 beats after the reset values in `top_thp_track_long_400_reset`),
  and software is expected to lower the rate. In the THP build software
  raises both thresholds to 0x004C00 for a long line and the line holds
  TRACK (`top_thp_track_long_400`), with about 7 % of its decisions wrong,
  which the PCS's decoder must carry. No run shows yet how a linked start-up
  on that line behaves with the raised values, and the full-size start-ups
  have not been rerun at the new resets.
- In the THP build the phase detector reaches from -14 to +11 codes on the
  mid cable at 400 MBd with the equalizers frozen, measured in float as
  Phase detector in the specification describes (`python3 -m
  dv.model.timing_study scurve --cable mid`). The modulo slicer decides on
  every odd level out to 79, so once the interference spreads over more
  than a level its error depends on the interference alone and carries no
  timing. A phase step past the reach
  therefore costs a full retrain rather than a return by itself. In
  `top_thp_track_phase_step` a step of +20 codes ends TRACK by the MSE count,
  and the line is back in TRACK inside the start-up bound (figures under
  Measured results). A term on a linear estimate of the
  partner's precoded value, whose range ends at 16 levels either way, keeps
  its sign from 4 to 40 codes on every cable, and a float loop that adds it
  while the MSE is above `LOCK_MSE` returns from both 20-code steps in 2,500
  to 3,500 beats on the mid cable (`python3 -m dv.model.timing_study`). It
  needs a soft recursion over the partner's set on every pair and is not in
  the RTL.
- The same limit fails the THP build's phase step right after echo
  convergence (`top_thp_track_step_after_cancel`). A step of +12 codes in
  the first cycle of the slave's EQUALIZE is still there when the set comes
  in after EXCHANGE, some `MSE_p` is still above `LOCK_MSE` 8,192 beats on,
  and the loop then walks on to 16 to 22 codes with no lock and 4,652 of
  8,192 decisions wrong. The DFE build returns from the same step to -0.05
  codes. The model shows the same run.
- The loaded-set THP tracking tests precode the far end with the cable's
  stored partner set (first tap near 0.67), while the block's training
  feedback set, which is read-only, keeps what the short start-up before the
  load trained (first tap 0.11 to 0.21). The FEXT rebuild of the partner's
  line signal therefore runs on a set that is not the partner's in those
  tests. How much this costs them has not been measured.
- CI with coverage, formal proofs and mutants is meant to take about half
  an hour. A `.ci/run` of the tree before the long top tests moved to plain
  builds took 8,328 s on the 8-core CI machine, and earlier ones took 4,697
  to 5,813 s. The model checks of the linked runs are the largest share of
  `make test`, and the THP coverage build simulates several times slower
  than the plain one (next entry), which is why the long top tests run on
  plain builds and six THP linked runs run by name only. No `.ci/run` of
  the present tree has finished here: the one started ran the machine out
  of memory beside a layout and test builds and was stopped in its test
  stage. The coverage build has also slowed since an earlier tree for the
  same test and simulated time (`make COVERAGE=1
  test-top_thp_track_long_400`: 525 s of simulation CPU at the tree of the
  4,868 s run, 1,084 s now; `make COVERAGE=1 test-top_startup_mid_400`:
  173 s and 210 s), while the plain full-size THP build did not
  (`make test-top_thp_frozen_mid_400_full`: 34 s and 32 s). The cause has
  not been found.
- Verilator 5.052 counts toggles of a signal wider than 64 bits with a bit
  loop that runs to the top of the signal for every changed 32-bit word.
  The loop is quadratic in the width, which is most of the THP coverage
  build's slowdown (its carry-save trees have 6,072-bit ports), and its
  shifts credit a word's changes to the same bit positions in the words
  above it. Bits of wide ports can therefore count as toggled when they
  never moved, so the port toggle figures above overstate what the tests
  toggle. By how much has not been measured over a whole coverage run.
- The layout sign-off is not complete on the present RTL and SDC. Sixteen
  of the 21 runs of `PNR_UNITS` are on it. sec_adapt and the THP build's
  sec_txhist were laid out before their last change and have not been run
  again, and sec_replica, sec_ffe and sec_ffe_thp have not yet been laid
  out. Neither build has been synthesized whole on the present RTL, so
  the gate-level reset run is on an earlier netlist, and the frozen-case
  gate-level run has not been repeated.
  The unit synthesis rows of sec_csr, of sec_ffe at full size and of
  sec_adapt at full size and at its layout sizes in Measured results were
  run before those units' last changes.
- The wrappers sec_replica and sec_ffe have layout runs of their own
  (sec_replica, sec_ffe and sec_ffe_thp), which have not yet been laid out.
  sec_ffe keeps its four pairs at any size, so it runs at its smallest
  legal size of two taps with one precursor and still synthesizes to 36,800
  cells in the DFE build and 37,844 in the THP build.
- sec_slicer and sec_fext have no layout run, because their four pairs are
  fixed and no legal size fits under 40,000 cells. Four slicer lanes alone
  come to 53,832 cells, and the THP build adds a 24-tap training feedback
  filter per pair. sec_fext synthesizes to 57,788 cells at its smallest
  legal size of 4 taps, where every level table remains. The logic they
  hold around their pair units (the slicer's front pipeline, decision
  histories, post-reset hold and swap wavefront, the FEXT decision delay
  and swap token, and the coefficient read buses of both) is therefore
  timed by the whole-block synthesis alone, before placement, and has not
  been routed or hold-checked.
- The refusal of a `SWAP` or `ARM` judged in the cycle a restart fires at
  once depends on the phase checks of that cycle, so the path runs from
  sec_train through `init_due` into sec_csr in one cycle. The per-unit
  port budgets of `syn/constraint.sdc` do not cover a path across two
  units, so only the whole-block synthesis times it (within the DFE
  build's +373.0 ps worst slack, before placement). The full-size block
  and the THP build have not been timed with it. In the THP build the
  refusal of a `RATE` change now also depends on `exchange_pass` from
  sec_train in the same cycle, and no synthesis has timed that path yet.
- The gate-level runs cover the DFE build only.
- A `HALT` that acts in the cycle in which a restart waiting for a swap
  would fire replaces the restart (IDLE, no `retrain_req`), but a `SWAP`
  or `ARM` judged in that cycle answers SLAVEERROR in the design and the
  model alike. Responses refuses a `SWAP` in the cycle a waiting restart
  fires (to INIT or to IDLE), and Entering and leaving training says the
  `HALT` replaces the restart, so the specification does not settle
  whether the restart fires in that cycle. This was run at the top level
  in both builds and is not in `make test`.
- An acquisition retry drops the DFE updates decided in its cycle, and the
  design then leaves those updates' dither words where they were, while
  the model advances them as for any update it decides. With a dithered
  EQUALIZE DFE step (`STEP_4_1_0` gear 0 at 22) the DFE taps and soft
  values differ from the model by one LSB from the first retry on. The
  training feedback filter of the THP build advances its word as the
  model does. Dither and Initialization do not say which is right, so the
  design or the model is wrong and the specification must settle it. The
  reset step table never dithers the DFE (`top_retry_dfe_dither`).
- The model opens the undefined adaptation window after a stretch of more
  than one cycle without a beat at 200 MBd as well, which Clock, reset and
  cadence does not call a fault, so the trace check compares less than it
  could around such stretches. Its residual and decision spans after a
  fault also reach a little past the window the specification gives
  (dv/model/README.rst). Found by reading the model, not by a failing run.
- Several bound checkers restate the logic they check, so a fault in that
  logic passes them, and the model traces and unit references are then the
  only check. This was found by reading the checkers, with no mutant run
  on each case:
  - `a_init_due` (sec_train_chk) asks only that every INIT without a
    `START` was announced, from the same terms that build `init_due`, so a
    spurious `init_due` (one that refuses a `SWAP` judged with a restart
    into IDLE) passes it.
  - `a_start_acts` (sec_csr_chk) copies the RTL's wait rule for a `START`
    that meets a swap.
  - `a_no_write_in_swap` judges a window write by the cycle it enters, not
    the cycle it is taken, so a write taken during a swap and held behind
    pending reads past the swap's end would land without firing it. No
    assertion covers the refusal of the shadow precoder window while
    `PRECODER_ARMED` is set.
  - `a_held_level` and `a_odd_level` (sec_slicer_chk) take the held
    decisions from the slicer's own count, and the model compares from
    `SEC_FLUSH` on, so a hold that ends one beat early or late is caught by
    neither.
  - `a_read_marked` follows the adapter's beat pipeline, `a_read_group`
    compares two copies of the same group count, and `a_hold_covers_read`
    uses sec_diag's own word select, so they catch a broken mark or group
    count but not a wrong j0. `cap_ahead` is compared by no unit test of
    sec_adapt. The j0 rule and the dropped updates are checked by the
    model against the top-level traces (`top_diag_capture_reset`) and by
    the unit reference (`diag_gap_400`, `diag_gap_200`).
- `top_pending_writes` asks only that no more than four writes are
  pending, not that four are reached, so a slave that takes one write at a
  time passes it at the top level. The unit test `csr_pending_writes`
  requires exactly four.
- `top_thp_write_before_late_arm_400` and `_200` accept in the testbench
  either bank for the written word, and only the model check of the window
  reads and line-driver words holds them to the live outcome that the
  specification gives.
- Mixed management traffic (`csr_mixed` in Measured results) stays below
  one beat per cycle, because at most four reads and four writes may be
  pending, the allowance included, and a read is answered only after the
  coefficient return.
- The first decisions after `reset` come from unreset chain registers, so
  the model compares values only from `SEC_FLUSH` on, as the specification
  allows.
