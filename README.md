# Winkler-PCU

Winkler-PCU is a droop-response and power-capping controller for a CPU of 32
cores in eight voltage-frequency domains, written in SystemVerilog for one
400 MHz clock on ASAP7. It watches a supply sensor at every site, throttles
the cores of the affected domains within five cycles of a first droop, finds
supply resonances with Goertzel bins and damps the core activity that drives
them with per-core token buckets, holds package power and current to their
limits with three PI limiters, divides the resulting budget among the cores
once every 10 us by weighted max-min sharing, and steps each domain's voltage
and frequency through its regulator and clock generator in a safe order.
Each core's integrated LDO can run the core below its domain's rail by a
trim of its own, and is bypassed within the five-cycle droop bound, on every
rise of voltage and on a fault. A tracking loop per site can lock to a
flagged supply resonance and stretch the clock of the site's domains in a
window centred on each predicted supply minimum. The blocks of up to eight
sockets can share one platform power budget over a sideband link, each
socket's package budget capped by the share that a coordinator on socket 0
grants it by weighted max-min over the sockets' demands. Software reaches
it over APB4.

This is release 1.3, which `BUILD[31:24]` reads as 0x13. It adds budget
sharing between sockets to the features of release 1.2, which brought
phase-aligned clock stretching, and fixes the phase trackers' false lock at
low tones, programs their clamp range in fractions of a bin spacing and
mends the 16-site timing paths of release 1.2 (the timestamp, the log's time
capture and the CORDIC). With the sharing strap low, sharing
is disabled at reset and the block behaves as release 1.2 at every other
port and register, except that `BUILD` reads release 1.3, bits 13 and 14 of
`IRQ_ENABLE` can be written, the sharing region at 0xD000 is mapped, the
link's transmit valid stays low, and the phase trackers follow the new lock
rule and `PHASE_RANGE`. Release 1.1 brought per-core LDO control. The known
issues are listed at the end of this page.

The ports and registers are specified in [doc/interface.rst](doc/interface.rst),
and the C register header is [sw/wk_pcu_regs.h](sw/wk_pcu_regs.h). The review
findings and the tests that cover them are in
[doc/design_review.rst](doc/design_review.rst), and the test plan is in
[doc/test_plan.rst](doc/test_plan.rst).

## Block diagram

```
                +----------------------------------------------------------------------------+
i_sense_code -->| wk_sense --site level--------------> wk_droop --level per core, regulate---+--> o_core_throttle
i_sense_valid   |  | calibrated sample                   ^   ^   ^ damping pulse             |--> o_clk_stretch
                |  +--------> wk_phase --prediction------+   |   |                          |--> o_ldo_regulate
                |  |          (trackers, one per site)                                       |
                |  v               ^ flags, averages, bin words                              |
                | wk_decim --> wk_goertzel --results--> wk_resdet --flags--> wk_damp         |
                | (CIC, FIR,   (bins, CORDIC,           (averages,          (token           |
                |  DC block)    window, log power)       thresholds, sweep)  buckets)        |
                |                                        |   | allow, stall     ^ current    |
i_ldo_fault --->| wk_ldo (lane per core: setpoint, bypass, held VID, faults) ----------------+--> o_ldo_vid
                |  ^ nominal VID, ready        | held VID per domain                         |
                |  |                           v                                             |
regulators  <-->| wk_dvfs (8 sequencers) <------------------------------------+              |
clock gens  <-->|                                                 target level |             |
i_core_events ->| wk_telem --averages, trip--> wk_cap --budget--> wk_alloc --grants----------+--> o_core_grant
i_domain_temp ->| (estimates, energy,          (PI limiters,     (water fill, boost,         |--> o_core_boost_ack
i_therm_trip -->|  windows, thermal)            emergency)        targets)                   |
                |                                 ^ share S         | hold, demand               |
i_link_rx ----->| wk_share (link, member, coordinator on socket 0) <--+                          |--> o_link_tx
i_socket_* ---->|                                                                            |
                | wk_regs: APB4 registers, commits, event log and snapshot RAMs, interrupts  |<-> APB4, o_irq
                +----------------------------------------------------------------------------+
```

## Features

- Eight sensor sites (1 to 16 by parameter), each with offset and gain
  calibration, missing and stuck sample detection with recovery, and two
  first-droop comparators with hysteresis against a reference that follows the
  domain's stored nominal voltage.
- Per-domain throttle levels 0 to 3 with programmable escalation and hold,
  conflicting sites resolved to the highest request, clock-stretch requests,
  and a five-cycle bound from sample to throttle.
- Per-site decimator with a run-time ratio from 4 to 64 (CIC by R/2 and a
  compensating FIR per ratio that decimates by two, then a DC blocker), and
  eight Goertzel bins per site (2 to 16) with a shared CORDIC, optional Hann
  window, block lengths from 64 to 4,096, wideband energy and 16-bit log power
  words, all settings shadowed and applied together at a block boundary.
- Resonance detection per bin against the site's wideband power and an
  absolute power floor, with averaging, persistence and hysteresis, and a sweep mode that reports the
  peak.
- Per-core dual token buckets (rate, depth, peak) with a tight set for
  domains under a flagged site, and LFSR-staggered level-1 throttle pulses.
- Per-core current and power estimates, a 64-bit package energy counter,
  three running averages from 1 ms to 64 s, domain temperatures and the
  thermal trip.
- Three PI limiters (short and long power, current) with anti-windup, the
  lowest setting the budget under the ceiling, and a thermal emergency level.
- Weighted max-min allocation of the budget with minimum guarantees,
  proportional scaling of the minimums, boost admission in rotating order, and
  a target level per domain. Empty domains are parked.
- Eight DVFS sequencers with ordered voltage and frequency steps, retargets,
  accept and response timeouts, error handling, stray-response counting and
  resynchronization after enable or fault clear.
- Per-core LDO control: a setpoint per core at the domain's nominal VID
  less the core's trim, held at a floor and regulated only with the set
  headroom, bypass of at least the switch time on every voltage rise, droop,
  fault or disable, a held VID per domain that the sequencer waits on before
  it raises the frequency, a droop bypass at edge 5 beside the throttle, and
  sticky faults that stall the core until its bypass has lasted the switch
  time, each logged.
- Phase-aligned clock stretching: a tracker per site, started on a flagged
  resonance from its strongest bin's word, with a DC blocker, I/Q mixers
  and low-pass filters, a normalized proportional-integral loop whose
  shifts scale with the tone, lock and unlock counts, and a request while
  the phase predicted for the clock generator's latency lies in a window
  around the supply minimum, ORed per domain into the stretch register at
  edge 5 beside the reactive term. Lock gained and lost are logged, and a
  lost lock interrupts.
- Budget sharing between sockets: a member in every block and a
  coordinator on socket 0, joined by a 16-bit sideband link of seven-beat
  frames with a CRC-16 and counted drops. The coordinator keeps a committed
  value per socket whose sum never exceeds the platform budget, divides the
  excess over the floors by weighted max-min against the demands once an
  epoch, issues decreases before increases, retries under new sequence
  numbers, takes a silent socket out of contact and reclaims its share after
  a quiet time. A member falls to its floor when grants stop, and a strap
  enables sharing out of every reset. The protocol was checked in a Murphi
  model before its RTL was written (`make model`).
- APB4 register file of one block per region, with a loop-group commit, a
  spectrum commit and a VF-table commit, sticky status, counters, an event log
  of 128 entries with spectrum snapshots that software releases, and an
  interrupt.

## Using it

Every check runs from the Makefile. The tools each step uses, and their
versions, are listed in [tools/README.rst](tools/README.rst).

| Command | What it does |
|---|---|
| `make lint test elab mutants coverage formal` | The test command, as CI runs it (`.ci/run` starts the proofs beside the tests). |
| `make lint` | Lint of all nine builds with Verilator -Wall and slang. |
| `make test` | Unit testbenches and top-level scenarios, assertions on, random initial state. Every model carries coverage counts, and each test writes its own data file. `COVERAGE=0` builds plain models. |
| `make elab` | Structural check: no latch, loop, undriven or multiply driven net. |
| `make mutants` | Runs the deliberate test bugs of [dv/mutants/mutants.tsv](dv/mutants/mutants.tsv). |
| `make formal` | SymbiYosys proofs under dv/formal on three job slots (`FORMAL_CORES`), beside the proof testbenches and the allocator's pass invariants in the simulator. Any task that does not end in a pass fails it. |
| `make synth` | Synthesis of the default build at the slow corner, with the worst slack of each unit and of the LDO paths. `SYNTH_BUILD=cores64` with a BUILD of its own synthesizes the 64-core build. Not in CI. |
| `make pnr` | Synthesis and layout of the whole design at a reduced size in the stock ASAP7 flow, with checks of routing, DRC and timing at both corners. Not in CI. |
| `make equiv` | Equivalence proofs against the RTL: the reduced build's synthesized netlist, the routed netlist of `make pnr` (run it first, with the same BUILD), and the default build unit by unit. Not in CI. |
| `make gate` | The reduced build's synthesized netlist simulated from unknown state with the ASAP7 cell models: reset, register reads and a first-droop crossing. `make gate-routed` runs the routed netlist. Not in CI. |
| `make coverage` | Merges the coverage data of the last `make test` and reports lines, branches and cover points per unit against 90%. It fails on a missing, stale or failed test's data unless it may run that test again (`COVERAGE_RERUN=1`, the default outside CI). |
| `make measure` | The target measurements too long for CI: the full spectrum accuracy cross, the resonance runs, the capping steps, the phase range at R = 64 and N = 4,096, and the longer sharing runs at two, three and eight sockets. |
| `make model` | The protocol model of budget sharing between sockets under rumur (Debian package `rumur`): two safety runs, a progress run, and runs with deliberate protocol faults, each of which must be caught. `MODEL_RUN=progress` runs one of them. Not in CI. |

The harness runs one scenario at a time, for example
`build/sim_default/wk_sim --scenario resonance --f-res 37.5e6 --q 6 --decim 4 --block 1024 --seed 11`
or `build/sim_default/wk_sim --scenario cap-step --pl-short 180 --cores 32 --seed 3`.
`build/sim_default/wk_sim --scenario ldo` prints every core's setpoint, state,
voltage and held VID through a rise and a fall of the levels, and
`build/sim_default/wk_sim --scenario stretch --f-res 37.5e6 --q 6 --decim 4 --block 256 --lead 3 --width 64 --snr 20 --seed 1`
prints each site's lock time, seed bin, tracked frequency and amplitude, the
histogram of window centres around the supply minima, and the share of
minima that the predicted and the reactive stretch cover.
`wk_sim --list` names them all, and [dv/harness/README.rst](dv/harness/README.rst)
describes the options and plant models.

## Measured results

Figures from the default build unless a row says otherwise, with the make
target that measured each. The RTL is that of commit c2aa10d: release 1.3
(commit efa2580) with `CAP_STATUS` pairing the budget and the binding input
of one cycle, the sharing coordinator taking the floor from a copy of its
own, forming every socket's results side by side and taking `SHARE_HELD_P`
from the sum and `P` after each edge, and the angle steps of the CORDIC, the
magnitude engines, the Goertzel pipelines and the phase lanes restructured
for the 16-site clock with every register's cycle and value unchanged. The
rows of the test count, lint, mutants, coverage and the proofs as a whole
are from the run of `.ci/run` given below the table. The five-cycle
and sharing rows of `make test` are from the logs of release 1.3's run of
`.ci/run` on commit 962fbee and were not read again from this run's logs.
The spectrum rows come from runs of their tests against the reference as it
now stands. The phase rows were measured on commit
5059c3f by running the named tests alone, the top-level ones at the default
build unless the row names another. The RTL commits after 5059c3f change
only the sharing coordinator, the sharing register region, the wiring of
the coordinator's start through the register file, wk_share and the top
level, and three assertions of the telemetry and resonance units, and
after efa2580 the capping unit's binding output to the status read and the
coordinator, and after 72c7c1e the restructured units above. The tests of
`make test` that those rows name passed again in the `.ci/run` below, but
their figures were not read again from that run's logs. The rows of `make measure` were run for release 1.2 on
commit c0503b1 and were not run again for release 1.3, except its sharing
runs, which were run on the RTL of efa2580 with the runner of `make measure`,
without coverage counts, on a machine loaded by other runs (all ten pass). The rows of synthesis, layout, equivalence and the
gate-level test are from commit c2aa10d unless the row names another
commit.

| Figure | Requirement | Measured | Target |
|---|---|---|---|
| Sample crossing a threshold to throttle at every core of the domain | at most 5 cycles | 5 edges, counting the sampling edge, on every one of 5,986 crossings; also 5 edges while damping pulses run | `make test` (`droop_bound`, `damp_droop`) |
| Sample crossing a threshold to LDO bypass at every regulating core of the domain | within the 5-cycle bound, at the edge of the throttle | 5 edges, the same edge as the throttle, on every one of 47,953 regulating-core crossings at droop level 1 and 34,182 at level 2 (32 cores), 4,859 at 4 cores and 101,784 at 64 cores | `make test` (`droop_bound` with `--opt ldo=1`) |
| Throttle and reactive stretch with the phase trackers locked or tracking | at most 5 cycles, unchanged | throttle at 5 edges on every one of 9,034 crossings; the stretch of every masked domain within 5 edges on every one of 4,589 level-2 crossings (earlier than 5 where a predicted window was already on), at 8, 1 and 16 sites | `make test` (`droop_bound` with `--opt phase=1`) |
| Stretch in force at the supply minimum after lock: Q 6 resonance pumped at its frequency, damping off, tone-to-noise 20 dB, 6.25, 12.5, 25 and 37.5 MHz, R = 4, N = 256 and 1,024 | at least 95% of periods (architecture, Phase-aligned clock stretching) | 100.0% of periods in every domain of all 13 runs (the eight tone and block cases, a clock-generator latency of 3, and one case each at 1 and 16 sites and at 2 and 16 bins); the reactive stretch alone covers 0.0 to 0.1% at 25 and 37.5 MHz, 0.0 to 0.3% at 12.5 MHz and 13.1 to 17.6% at 6.25 MHz | `make test` (`stretch.1` to `.14`) |
| Window centre against the supply minimum | within max(1 cycle, 1/16 period) in at least 95% of periods (architecture, Phase-aligned clock stretching) | 100.0% of periods in the same runs; with a known sinusoid on one tracker, mean centres within 0.4 cycles of the minimum from 12.5 to 37.5 MHz and 0.58 to 0.86 cycles early at 6.25 MHz, and `Iv` positive in every locked cycle | `make test` (`stretch.*`, `tb_phase.1` to `.9`) |
| Lock after the site's flag, seed half a bin spacing off the tone | within 16,384 cycles at the alignment tones (architecture, Phase-aligned clock stretching) | 1,350 to 3,468 cycles at every site of `stretch.1` to `.9`, the slowest at 6.25 MHz and N = 256, and 1,452 to 3,142 at 25 MHz with N = 64 and 4,096 (`stretch.36`, `.37`); 1,362 at the sites1 build, 1,230 to 1,956 at sites16, 1,944 to 2,466 at bins2 and 1,518 to 2,364 at bins16 (`stretch.11` to `.14`) | `make test` (`stretch.*`) |
| Lock of lower tones, down to the R = 64 band, seed half a bin spacing above the tone | a lock on the tone or none (specification, Phase-aligned clock stretching), time reported with no figure | 3.125 MHz at R = 8: 6,378 to 6,660 cycles; 1.5625 MHz at R = 16: 13,098 to 13,380; 781 kHz at R = 32: 22,842 to 23,124; 391 kHz at R = 64: 43,344 to 43,398; 195 kHz at R = 64: 106,566 to 130,440. Every lock gained with `F` inside the lock band (at most 0.5 kHz from the tone at R = 64, against bands of 6.1 and 3.05 kHz) and every minimum covered. In the unit testbench, seeded half a spacing off either side, 9,790 to 753,002 cycles, the slowest at 195 kHz seeded below | `make test` (`stretch.31` to `.35`, `tb_phase.51` to `.56`) |
| Tone half a bin spacing off the seed with `PHASE_RANGE` at its reset value | reached at every N and R (specification, Phase-aligned clock stretching) | reached and locked on at N = 64 and 4,096, R = 4 and 64, in the unit testbench (3,598 to 205,823 cycles) and at the top level at R = 4 with N = 64 and 4,096 and at R = 64 with N = 64 (141,438 to 172,920 cycles, `F` within 2.9 kHz of the tone against a band of 6.1 kHz); tones 1.5 and 3.5 spacings off hold `F` at its clamp edge and never lock | `make test` (`tb_phase.61` to `.66`, `stretch.36` to `.38`) |
| Flagged bin whose tone stops just before the seed | no lock (specification, Phase-aligned clock stretching) | every tracker seeds and runs, and none locks or logs a gained entry over 65,536 cycles at 8 sites and 25 MHz, nor at the sites1, sites16 and bins2 builds at 6.25, 37.5 and 12.5 MHz, nor over 58,000 to 398,000 cycles in the unit testbench at 37.5 MHz, at 6.25 MHz on two sites and at 391 kHz with R = 64 | `make test` (`phase_tone_off.*`, `tb_phase.41` to `.43`) |
| Duty of a locked site's request | W/256 of each period, within one cycle | every run within one cycle of W/256 of the period at widths 16, 64, 128 and 200, at 12.5 and 15 MHz; time high 6.24 to 6.25%, 25.00%, 50.00 to 50.01% and 77.89 to 78.12% against 6.25, 25.00, 50.00 and 78.12% | `make test` (`stretch_duty`) |
| Predicted request on a domain without a locked mask site | none | none, checked by `stretch_duty` and by an assertion in wk_phase at every edge of every run | `make test` |
| Lock through a DVFS voltage step, a settings change of the tracked bin, and a tone between two bins whose flags trade places | lock kept, alignment within its figure (architecture, Phase-aligned clock stretching) | lock kept with no lost event through a 384-code step down and up at 6.25 MHz, with the stretch in force at 100% of minima after each step; kept through a new word committed to the tracked bin and through a glide between two bins | `make test` (`phase_dvfs_step`, `phase_bin_reprogram`, `phase_bin_between`) |
| LDO headroom against a first droop on the 37.5 MHz, Q 6 package PDN, the LDO rails coupled to it | with `LDO_HEADROOM` at the dropout plus the depth the droop reaches before the edge-5 bypass, no LDO fault; one code less, the dropout faults, stalls, is logged and interrupts | depth at the rail before the edge-5 bypass 1.62 codes (8.1 mV) at 32 cores, 1.60 at 4 and 1.66 at 64 (package R scaled by 32 over the cores), the deepest of the droop, 2 cycles after the load step; at headroom 4 (dropout 2 plus 2) every regulating lane holds its setpoint with 0.34 to 0.40 codes to spare, bypasses at edge 5 and never faults; at headroom 3 the lanes at trim 3 (3 of 4, 1 of 1, 7 of 8) drop out from the crossing's sample by up to 0.66 codes, fault at edge 3 and stall 12 edges, each logged, with the interrupt; the per-core rule judged every core at every edge. Measured on commit e901932, whose LDO unit is that of release 1.1 | `make test` (`ldo_rail_hold`, `ldo_rail_dropout`) |
| Bin power against a NumPy transform of the same codes, whose groups of R input cycles are centred on the decimator's delay (the block's input cycles end 7 R + 24 cycles before its last sample), tones at least one bin spacing above DC and 20 dB above the floor, the block mean's leakage counted in the floor | within 0.25 dB at every block length and ratio | worst 0.143 dB (N = 64), 0.116 (128), 0.080 (256), 0.080 (512), 0.080 (1,024), 0.077 (2,048), 0.077 (4,096); per ratio 0.079 to 0.143 dB, worst at R = 32; window off 0.143 dB, on 0.077 dB; wideband words within 0.248 dB | `make test` (`tb_spectrum.1` to `.8`) |
| The same, every block length at every even ratio | as above | worst 0.141 dB over 71,053 bin results (N = 64, R = 10), against the same reference | `make measure` (`tb_spectrum.21` to `.24`) |
| Full-scale tones over 4,096 samples | no overflow | no accumulator assertion fired; worst tone bin 0.139 dB | `make test` (`tb_spectrum.12`) |
| Tone at 62.5 MHz at R = 4, beside an equal 37.5 MHz tone | no bin raised, 37.5 MHz bin within 0.25 dB | every folded bin at least 40 dB under an equal passband tone (7.8 dB of margin at the top level); 37.5 MHz bin 0.077 dB in the unit testbench and 0.104 dB at the top level | `make test` (`tb_spectrum.11`, `spectrum_fold`) |
| Ripple at a Q 6 resonance at 37.5 MHz, damping on against off, same seed | at least 6 dB lower, activity cut at most 15% | 46.89 to 13.45 mV p-p, 10.85 dB, no activity cut; site flagged 60 us (5.9 blocks) after the loop starts | `make test` (`resonance.11`) |
| The same at other resonances, Q and ratios | as above | Q 3: 9.32 dB; Q 10: 11.74 dB; 25 MHz: 11.77 dB; 15 MHz at R = 8: 23.47 dB; 8 MHz at R = 16: 22.03 dB with 4.6% cut; N = 256: 10.13 dB. With throttled work lost (no backlog): 3.37 dB with 19.1% cut, a miss | `make measure` (`resonance.21` to `.28`) |
| Short-window average after a load step, 1 ms window | within 3% of the limit within ten windows | 180 W: inside after 1.75 windows, peak +6.86%, final -0.14%; 150 W: 2.00 windows, peak +12.30%, final +0.08%; 220 W from load 0.3: 1.00 window, peak +2.78%, final -0.16% | `make measure` (`cap-step.3` to `.5`) |
| The same at longer windows, one-site build | as above | 1.43 ms window (571,608 cycles) at 180 W: inside after 1.75 windows, peak +6.58%, final +0.01%; 2.04 ms window (816,838 cycles) at 200 W: 2.00 windows, peak +5.88%, final -0.03% | `make measure` (`cap-step.6`, `.7`) |
| The same with a load, weight, minimum and requested level per domain, one-site build | as above | 180 W: inside after 1.75 windows, peak +2.01%, final +0.01%; every one of 1,125 passes equal to the reference allocation of its inputs | `make measure` (`cap_step_mixed.2`) |
| Allocation pass, strobe to grants | inside the 1,000-cycle period sequence | 261 cycles at 64 cores | `make test` (`tb_alloc_*`) |
| Sum of every socket's grants against the platform budget `P` | never above `P`, or the earlier `P` after a lowering until the decreases are answered or reclaimed, with up to 10% of frames lost, bit errors, cuts, resets, disables and changes of `P` (architecture, Budget sharing between sockets) | held at every edge of each of the 59 sharing tests that run the platform check, with no violation; the sum reached `P` exactly in most, and 23,980 of `P` = 24,000 at eight sockets | `make test` (`share_random.1` to `.3` and every `share*` test) |
| Shares against the weighted max-min reference, links up and demands held | equal from the second epoch after a change (architecture, Budget sharing between sockets) | 8 of 8 shares equal in the second and third epochs after the start at eight sockets, 4 of 4 after each of two demand changes | `make test` (`small.share_exact.1`, `.2`) |
| Adaptation after a demand step at one socket, default epoch, no loss, latency up to a period | every share at its new value within three epochs (architecture, Budget sharing between sockets) | within 1.82 epochs | `make test` (`small.share_adapt.1`) |
| The same at 10% loss | reported, no figure | within 1.85 epochs over four steps at two sockets | `make measure` (`small.share_adapt.11`) |
| The same at eight sockets, a step at each socket in turn | every share at its new value within three epochs (architecture, Budget sharing between sockets) | within 1.22 to 2.23 epochs over eight steps | `make measure` (`small.share_adapt.12`) |
| Shares against the weighted max-min reference at eight sockets, four demand changes | equal from the second epoch after a change (architecture, Budget sharing between sockets) | 8 of 8 equal in the second and third epochs after each change | `make measure` (`small.share_exact.11`) |
| Long random runs with loss, bit errors, cuts, resets, disables and demand steps | the sum of the grants within `P` at every edge | no violation over 3.76 and 3.73 million cycles at eight sockets (up to 10% loss in `.12`), 1.23 million at three and 2.45 million at two sockets of the default size; the highest sum equal to `P` in each | `make measure` (`small.share_random.11`, `.12`, `.14`, `sockets2.share_random.13`) |
| Member with no grant | `S` at its floor at its contact timeout, `H` at its floor after the next pass (architecture, Budget sharing between sockets) | `S` at `F` 16 periods after the last grant (the timeout), `H` at `F` 1.0 period later | `make test` (`small.share_contact.1`, `.2`) |
| A lost socket's excess given to the others | within the loss time plus the quiet time plus two epochs, 47 periods at the defaults (architecture, Budget sharing between sockets) | 36.2 periods after the cut in both directions, 36.1 with only the direction toward socket 0 cut; 36.17 at eight sockets (`make measure`, `small.share_contact.11`) | `make test` (`small.share_contact.1` to `.3`) |
| Five-cycle bound with sharing on | at most 5 cycles, unchanged | 5 edges on every one of 5,973 crossings at socket 0 of the two-socket build and 3,000 at a member of eight; with grants, reports and probes moving on the link, 5 edges on every one of 1,149 crossings at three sockets and 965 at two with loss, bit errors and back-pressure | `make test` (`sockets2.droop_bound.3`, `small.droop_bound.4`, `small.share_droop.1`, `.2`) |
| Grants against the package budget | never above it, equal to the model's allocation | held at every edge of every scenario, checked by the harness against the capping model's budget of each pass | `make test` |
| Unit and top-level tests | all pass | 509 tests: 506 passed, and `tb_spectrum.13`, `tb_spectrum.14` and `sites1.phase_damp_unlock.2` failed as known issues, built with an empty compiler cache and run with coverage counts in 1,235 s in all, the 21 model builds sharing the job slots with the tests, each test within the 600 s limit | `make test` |
| Lint | clean on every build | 9 builds clean in Verilator -Wall and slang | `make lint` |
| Latches, loops, undriven or multiply driven nets | none | none | `make elab` |
| Deliberate test bugs | every one killed or proved equivalent, at most two waived | 48 rows: 43 killed, 4 proved equivalent (m001, m034, m040, and m027 under held sweep settings), 1 waived as equivalent (m002), in 234 s; the 6 rows of release 1.3 (m046, m047, m049 to m052) are 3 control and 3 datapath, every one killed by the test its row names | `make mutants` |
| Size at the slow corner | none given | 543,533 cells (109,332 registers), 73,400.9 um2 | `make synth` |
| Setup slack at 2.5 ns, slow corner | no negative slack | +61.9 ps by the synthesis tool's own timer, in a phase lane, with wk_share at +141.7 ps (the coordinator and its running sum +234.0 ps); +658.9 ps by OpenSTA on the same netlist with the RAM macros, an ideal clock and no parasitics; the held VID into the sequencers +1,259.2 ps and the droop-bypass register +1,047.6 ps by OpenSTA. The socket straps are untimed, since the specification holds them stable around the last reset edge and while the block runs | `make synth` |
| Hold slack, fast corner | no negative slack | -13.8 ps before any hold repair (OpenSTA, ideal clock), on 22 paths from flip-flops into the RAM macros' address, write data and enable pins, so the target fails before layout (a known issue); no path between flip-flops misses; met after layout at the reduced sizes | `make synth` |
| Size and setup slack at 2.5 ns of the 16-site build, slow corner | no negative slack | 932,112 cells (182,946 registers), 124,722.7 um2; +40.5 ps by the synthesis tool's own timer, in a phase lane (a known issue gives the margins), the CORDIC +88.3 ps, the magnitude engines +50.3 ps, the sharing coordinator +156.7 ps and its running sum +205.6 ps; +643.0 ps by OpenSTA; hold before repair -18.8 ps on 26 paths, all into RAM macro pins | `make synth SYNTH_BUILD=sites16` |
| Size and setup slack at 2.5 ns of the 64-core build, slow corner | no negative slack | 618,161 cells (124,578 registers), 83,039.6 um2; +66.8 ps by the synthesis tool's own timer, in a phase lane, the sharing coordinator and its running sum +127.3 ps; +642.6 ps by OpenSTA | `make synth SYNTH_BUILD=cores64` |
| Hold slack of the 64-core build, fast corner | no negative slack | -13.7 ps before any hold repair (OpenSTA, ideal clock), a miss on 23 paths, all into RAM macro pins (a known issue); no path between flip-flops misses | `make synth SYNTH_BUILD=cores64` |
| Size and setup slack at 2.5 ns of the two-socket build (sockets2), slow corner | no negative slack | 523,581 cells (106,012 registers), 71,012.7 um2; +75.6 ps by the synthesis tool's own timer, in a phase lane, the sharing coordinator +333.2 ps and its running sum +381.1 ps; +599.1 ps by OpenSTA; hold before repair -19.5 ps on 25 paths, all into RAM macro pins | `make synth SYNTH_BUILD=sockets2` |
| Layout at NUM_CORES 4, NUM_SITES 1, NUM_BINS 2 | every net routed, no router DRC violation | 141,493 cells and the 2 RAM macros at 41.8% of the core; 0 unrouted nets, 0 DRC violations; at 4 cores, 2 sites and 8 bins 209,260 cells, 0 and 0 | `make pnr PNR_SIZES="cores4_sites1_bins2 cores4_sites2_bins8"` |
| Setup slack after layout, slow corner (WC) | no negative slack | +203.9 ps, total 0; ports timed against the integrator's registers, worst input path +279.2 ps; +174.3 ps at 4 cores, 2 sites and 8 bins | `make pnr` |
| Hold slack after layout, fast corner (BC) | no negative slack | +7.7 ps, total 0 (+38.4 ps at WC); worst output path +49.5 ps; +5.0 ps at 4 cores, 2 sites and 8 bins (+4.7 ps at WC) | `make pnr` |
| Synthesized netlist of the reduced build against the RTL | proved equal | equivalent, 125,751 cells, 66 s on two threads | `make equiv` (`equiv-reduced`) |
| Routed netlist of the reduced build against the RTL | proved equal | equivalent, 141,495 cells with the 2 RAM macros, 55 s on three threads | `make equiv` (`equiv-routed`) |
| Routed netlist at 4 cores, 2 sites, 8 bins against the RTL | proved equal | equivalent, 209,262 cells with the 2 RAM macros, 117 s on three threads | `make equiv-routed ROUTED_SIZE=cores4_sites2_bins8` |
| Default build against the RTL | proved equal | proved unit by unit, each of the 14 units synthesized alone and the top with the units as boxes. On commit c2aa10d the three units whose RTL differs from commit 72c7c1e are equivalent: wk_goertzel (215,911 cells) in 223 s, wk_phase (60,291) in 24 s and wk_share (28,128) in 11 s, on two threads. The top (507 cells), wk_regs (44,427) and wk_cap (6,098), whose RTL is the same byte for byte in commits 1aa0c53 and c2aa10d, were proved on 1aa0c53 in 31 s. wk_telem (12,493 cells) and wk_resdet (21,356) were proved on efa2580, and the other 7 units on 5059c3f, whose RTL of those units is the same byte for byte as that of c2aa10d | `make equiv` (`equiv-default`; on c2aa10d its proofs `default_goertzel`, `default_phase` and `default_share`) |
| Synthesized netlist from unknown state | leaves reset with every control output known, passes one top-level test | control outputs, the link's valid and start-of-frame among them, low and every LDO setpoint 0 from the first reset edge, `o_clk_stretch` low until the second threshold, every output known from the release on, the link data among them, with the LDO fault pins toggled during reset; reset values of 14 registers, of the phase region and of `SHARE_CTRL`, `SHARE_PLATFORM` and `SHARE_STRAPS` correct, 0xE000 and a hole of the phase region refused; every LDO setpoint at the boot VID once written; throttle at both cores of the masked domains and stretch at level 2, five edges after each threshold crossing; passes after 176 cycles | `make gate` |
| Routed netlist from unknown state, same test | none given | passes after 176 cycles, the routed netlist of 4 cores, 1 site and 2 bins | `make gate-routed` |
| Line and branch coverage of the RTL | 90% of lines and branches, and the test plan's cover points | 99.4% of line points (1,246 of 1,253, Verilator counting a block of statements as one point) and 99.0% of branch points (1,390 of 1,404) over the 506 tests that passed, every unit at or above 96.6% of branches; wk_share alone 154 of 156 lines (98.7%) and 288 of 294 branches (98.0%), the coordinator 57 of 57 and 158 of 164, wk_phase 75 of 76 and 112 of 116, wk_ldo 15 of 15 and 18 of 18; 98 of 98 cover points hit, the 21 of sharing among them; the generated tables and the unreachable points of `dv/coverage/exclusions.txt` excluded, each with its reason | `make coverage` |
| Five-cycle bound, proof | proved | proved by k-induction at depth 7, at 2 sites and 4 cores, for the throttle and for the LDO regulate bits of the crossing's domains at the same edge, with a free predicted request per domain; stretch is proved to be the level-2 term ORed with the previous edge's prediction, and every domain crossed at level 2 to be stretched within the bound; a cover shows a regulating core bypassed at the last edge of the bound; the same checks pass in simulation on three seeds | `make formal` (`droop`) |
| Phase tracker requests and error, proof | proved | on one lane with every input free, by k-induction at depth 6: a request only from a tracker that is locked and was active (enabled, site enabled, no sensor fault), and the normalized error `e` within -2**15 to 2**15 - 1; covers reach a request and `e` = -2**15; the same checks pass in simulation on three seeds | `make formal` (`phase`) |
| Sequencer ordering, proof | proved | command rules and the plant's frequency-voltage rule proved by k-induction, with responders owing at most two answers and the table held for the plant rule; with two LDO lanes (`ldo` task, depth 4), no frequency command beyond the held VID, regulation entered only after `LDO_SWITCH` cycles of bypass, and the held VID never above the lanes' values; all also pass in simulation on three seeds | `make formal` (`dvfs`) |
| Grant sum within the budget, proof | proved | proved by k-induction at depth 6 at 2 cores, with pass invariants bound into the allocator, which also run in the allocator testbenches; a whole pass with a boost admitted is covered; undecided at 4 cores (a known issue) | `make formal` (`alloc`) |
| No bucket above its depth, proof | proved | proved by k-induction at depth 3 on wk_damp itself at 4 cores and 1 site, every input free, the check bound into all 8 buckets; a cover shows every bucket filling; the same unit passes in simulation on three seeds | `make formal` (`damp`) |
| Coordinator's table sum within the platform budget and raises only from headroom, proof | proved | proved by k-induction at depth 4 at two sockets in 50 s beside the tests, with reports, answers, sent strobes, period strobes, enables, start strobes and resets free, and the settings as the register block gives them: at their reset values after a reset edge, changed only while the coordinator is stopped, with `P` at least `2F`; assuming a report's floor equal to the coordinator's and its `H` at most its socket's `C` outside `START`; the same checks pass in simulation on three seeds with behavioural members on a lossy link | `make formal` (`share`) |
| Protocol model of the sharing messages | every run decided, every deliberate protocol fault caught | two safety runs pass (587,660 and 1,400,656 states, 163 and 262 s), the progress run passes (931,208 states, rumur's liveness check, 160 s), and all eight fault runs are caught in 3 to 172 s, four of them the counterexamples of the rules as first written. A first run of all eleven on one thread, beside synthesis and tests at a load average of 15 to 30, left the progress run and two fault runs undecided at the 300 s limit; those and the two runs it had not reached were run again on two threads | `make model` |
| Proofs and their simulation checks, whole | every task decided | every task passed, 183 s on two job slots beside the tests, the droop-bound proof the longest at 82 s and the coordinator proof 50 s | `make formal` |

`.ci/run` (`make lint test elab mutants coverage formal`) passed from a fresh
clone with an empty HOME in 24 min 30 s (1,470 s) on 8 cores, on commit
c2aa10d, with nothing else running on the machine. A second run, on commit
4df2658, which changes only this README, passed in 27 min 43 s (1,663 s)
under the same conditions, with the same test, mutant and coverage results
(make test 1,368 s, make mutants 294 s, make formal 216 s). The test run, the model
builds and the mutants share one pool of job slots, and the proofs take two
slots of their own until they end.

Synthesis of the default build (`make synth`) gives these figures per unit on
commit c2aa10d. The tool builds for 1,950 ps and its timer checks the constraints'
2,500 ps. The flat netlist names registers by unit but not the other cells,
so the registers are counted by the names of the netlist's flip-flops. The
synchronizers of the thermal trip pin (2) and of the LDO fault pins (64) and
the top level (1) hold the other 67.

| Unit | Registers | Worst setup slack, synthesis timer |
|---|---|---|
| wk_goertzel (with its CORDIC and magnitude engines) | 44,896 | +74.3 ps in the CORDIC, magnitude engines +163.5 ps |
| wk_decim | 12,774 | +148.3 ps |
| wk_regs | 10,909 | +185.4 ps |
| wk_phase | 7,850 | +61.9 ps |
| wk_alloc | 7,668 | +328.6 ps |
| wk_resdet | 5,879 | +347.9 ps |
| wk_damp | 5,728 | +428.1 ps |
| wk_share | 5,148 | +141.7 ps |
| wk_sense | 2,840 | +359.5 ps |
| wk_telem | 2,414 | +287.4 ps |
| wk_cap | 1,152 | +288.6 ps |
| wk_ldo | 928 | +427.0 ps |
| wk_dvfs | 600 | +440.2 ps |
| wk_droop | 400 | +371.7 ps |
| wk_timebase | 79 | +779.9 ps |

## Layout

`make pnr` synthesizes the whole design at the smallest size the project
tests (NUM_CORES 4, NUM_SITES 1, NUM_BINS 2) at the constraints' 2,500 ps and
takes it through the stock OpenROAD-flow-scripts flow for ASAP7: floorplan,
placement, clock tree, routing and the merged GDS, with the two RAM macros.
The default build is 535,277 cells after synthesis, far past one layout run,
while the reduced build keeps every unit and the top level with fewer cores,
sites and bins. Every size uses the same settings (syn/config.mk) and
constraints (syn/wk_pcu.sdc). The check reads the final DEF for unrouted nets,
takes the router's DRC report and count, and times the routed netlist with
its extracted wires in OpenSTA at the slow (WC) and fast (BC) corners. It
fails on an unrouted net, a DRC violation, negative setup or hold slack at
either corner, or a missing report.
`make pnr PNR_SIZES="cores4_sites1_bins2 cores4_sites2_bins8"` adds a second
size.

The port delays refer to two virtual clocks that stand for an integrator's
registers clocked in balance with this block, one for the maximum delays
(setup) and one for the minimum delays (hold). Until the clock tree is built
every clock is ideal. From then on, before each timing repair of the flow
and in the check, both take as source latency the earliest and the latest
clock arrival at the block's flip-flops (syn/port_clock.tcl): the setup clock
from the slow arrivals, the hold clock from the fast ones. The RAM macros are
left out, because the tree clocks them about 200 ps ahead of the flip-flops.
The flow times both corners under one set of constraints, so there the setup
clock carries the slow corner's latency and the hold clock the fast corner's,
and the check sets each corner's own.

| Figure | 4 cores, 1 site, 2 bins | 4 cores, 2 sites, 8 bins |
|---|---|---|
| Cells after synthesis (registers) | 133,126 (26,988) | 195,065 (39,563) |
| Cells after layout, beside 2 RAM macros | 141,493 | 209,260 |
| Cell area | 19,965.6 um2 | 29,603.7 um2 |
| Core area, utilization | 49,449.3 um2, 41.8% | 72,245.4 um2, 42.0% |
| Unrouted nets, router DRC violations | 0, 0 | 0, 0 |
| Worst setup slack at WC (total) | +203.9 ps (0) | +174.3 ps (0) |
| Worst hold slack at BC (total) | +7.7 ps (0) | +5.0 ps (0) |
| Hold slack at WC, setup slack at BC | +38.4 ps, +1,002.4 ps | +4.7 ps, +939.6 ps |
| Worst port paths at WC: setup from inputs, to outputs | +279.2 ps, +919.4 ps | +174.3 ps, +891.5 ps |
| Worst port paths at BC: hold from inputs, to outputs | +81.9 ps, +49.5 ps | +99.0 ps, +50.1 ps |
| Port clock latency, setup clock at WC, hold clock at BC | 330.2 to 363.3 ps, 178.7 to 196.8 ps | 436.6 to 460.1 ps, 233.1 to 252.1 ps |
| Held VID into the sequencer decision, setup at WC, hold at BC | +1,513.2 ps, +116.1 ps | +1,150.5 ps, +120.6 ps |
| LDO droop-bypass register, setup at WC, hold at BC | +723.6 ps, +50.3 ps | +689.3 ps, +39.2 ps |
| I/O pins, on pin slots | 693 on 9,380 | 704 on 11,312 |
| Hold buffers | 2,589 | 4,679 |
| Run time on 4 threads, synthesis and layout | 18 s and 143 s | 24 s and 185 s |

Both columns are from commit c2aa10d, whose sharing unit is laid out whole
at both sizes, because NUM_SOCKETS stays at 8. They ran one after the other
beside the equivalence proofs of the default build's units. The worst setup
path lies in a magnitude engine at the small size and on an input path into
a sequencer at the larger one. The worst hold path at BC lies in the
CORDIC at the small size and in a resonance lane at the larger one. At WC
the worst output hold path runs from the snapshot RAM to `o_prdata`,
+38.4 ps at the small size and +4.7 ps at the larger one (`o_prdata[27]`
and `o_prdata[22]`), where the larger layout's port hold clock followed a
later clock tree (402.5 to 426.3 ps at WC). On commit 5059c3f the
same path of the larger size missed by 3.4 ps and failed that layout's check,
so this margin depends on the tree that layout builds. Each layout
holds every phase tracker of its size, one at the small size and two at the
larger one. At 4 cores every domain has at most one lane, so these layouts
time the held VID without a minimum. The LDO paths are far from the worst:
the held VID reaches the sequencers' decision registers with about 1.15 to
1.5 ns to spare at WC, and the droop-bypass register of `o_ldo_regulate`
with about 0.69 to 0.72 ns. After synthesis, where the minimum takes four
lanes a domain at 32 cores and eight at 64, the held VID has 1,259.2 ps
to spare at 32 cores. With the ports timed against the clock at i_clk instead, the
release 1.2 layouts took 12,308 and 10,918 hold buffers, most of them on
the input paths.

## Sign-off checks

`make equiv` proves each netlist equal to the RTL with the team's
equivalence checker, with the synthesis stages as hints and the RAM macros
compared at their pins. Only a proof that ends equivalent passes, and a
time-out or no answer fails. The default build is too large for one proof, so
each unit is synthesized and proved alone, and the top is proved with its
units as boxes. `make gate` runs the reduced build's netlist in the simulator
with the platform's cell models and no timing, starting with every register
unknown. It holds reset for four cycles, with the LDO fault pins toggling, and
checks that every control output, the link's valid and start-of-frame
among them, is low and every LDO setpoint 0 from the first reset edge and
every output is known from the release on. The straps are held at 0, which
keeps sharing disabled, and the link is idle. It then reads fourteen reset
values (the LDO region's among them), the phase region's reset values,
`SHARE_CTRL`, `SHARE_PLATFORM` and `SHARE_STRAPS`, an unmapped address
(0xE000) and a hole of the phase region, checks
every LDO setpoint at the boot VID once that is written, and crosses
both first-droop thresholds of site 0 with domains 0 and 2 in its mask,
expecting the throttle at cores 0 and 1 and, at level 2, the stretch of those
domains five edges after the sample.

The equivalence flow was shown once to fail on a real fault. In a copy of
wk_droop's synthesized netlist one AND gate driving `o_escalate[1]` was
changed to an OR gate, and the checker, run as `make equiv` runs it on a unit,
ended not equivalent in 92.5 s with a counterexample in frame 1 that names
that gate. This deliberate test bug was run on a copy outside the tree and is
kept in no file.

`make coverage` reads the data files that every test of the last `make test`
wrote, because every test model carries Verilator's line and user coverage.
It merges them and reports lines, branches and cover points per file and
unit against 90%. It fails on a test whose data is missing, stale or from a
failed run (unless it may run that test again), on an unparsed line and on a
cover point never hit. The generated constant tables, the RAM models, the
checker code and eleven unreachable points are excluded, each with its reason
in dv/coverage/exclusions.txt. The test plan lists the figures.

## Known issues

Each line below was reread for release 1.3. None is a known data corruption
or hang.

- Every offered build meets the clock by the synthesis tool's own timer,
  with little margin: +40.5 ps at 16 sites and +61.9, +66.8 and +75.6 ps in
  the default, 64-core and two-socket builds, each in a phase lane
  (`make synth`). The thinnest paths move by up to about 200 ps between RTL
  changes that leave them untouched (the resonance lanes fell from +253 to
  +40 ps at 16 sites in one trial of the angle-step mend), because synthesis
  builds against a layout estimate that takes large fan-outs as buffered
  later, where its timer then sees one small driver.
- Before any hold repair, 22 paths of the default build, 23 at 64 cores,
  25 in the two-socket build and 26 at 16 sites, from flip-flops into the RAM
  macros' address, write data and enable pins miss hold at the fast corner
  by up to 13.8 ps (13.7 ps at 64 cores, 19.5 ps in the two-socket build and
  18.8 ps at 16 sites) on commit c2aa10d (`make synth`, OpenSTA with an ideal
  clock, which lists them in `sta_FF.log`). The macros' libraries ask 50 ps
  of hold on those pins, and with an ideal clock and the 20 ps hold margin
  these paths of about 56 ps fall short. `make synth` builds no clock tree and repairs no hold. No path
  between flip-flops misses. Layout repairs them, and both reduced layouts
  meet hold at both corners, but the default build is not laid out.
- A review of the sharing RTL on the way to release 1.3 found four faults,
  which are fixed and each has a test (`share_reset.txt`): one reset edge
  left the coordinator's sum, table and held `P` at values from before the
  reset, the budget ignored `S` in the first cycle after the enabling edge,
  a held increase at the edge that registers new targets set the held bit
  again, and the coordinator started one edge after the enabling edge. The
  same review found these, which were not changed in this release. The
  coordinator times a retry from the last grant sent to the socket rather
  than from the first send after the issue, so under transmit back-pressure
  a retry comes late by the length of the stall. The reference allows about
  1,024 cycles there, so no test shows it. When several sockets leave
  contact at one edge their waiting grants are dropped one per cycle, and
  the transmitter can start the waiting grant of a socket that has already
  left. A frame whose last beat arrives in the cycle before sharing is
  disabled is judged and counted at the first edge with sharing off, while
  the specification holds the counters while sharing is disabled. None of
  the three can raise the sum of the grants in force above `P`.
- The same review named structure that a later release should rework.
  `i_link_tx_ready` reaches the framer's enables and the coordinator's
  timers without a register, and the coordinator's event outputs are not
  registered. The seven counters of the sharing region are written out arm
  by arm, the assertion guard is repeated in six files, and the socket count
  times `F` is formed in two places.
- The edge tests read `SHARE_HELD_P` after a write of `P` from the first
  cycle that a bus read can reach, two cycles after the write's edge. A held
  `P` one edge late after a write shows only in the cycle between, so no
  top-level test checks that half of "Changes of P" at the exact cycle. An
  answer that brings the sum within `P` is checked at the exact cycle
  (`small.share_coord_edges_held.2`).
- The coordinator's edge tests (`share_edges.txt`) run at the small build
  only. They take the gap from a grant's issue to the first beat of its frame
  as three cycles, as the design gives it, because the specification does
  not say at which edge an issued grant enters its slot. They do not cover
  the quiet time restarted by a frame still being sent when the socket
  leaves, the retry and loss edges of socket 0's loopback, or a held issue
  started by the held socket's own answer.
- The random-state case of `share_reset_one_edge` showed that three
  assertions of release 1.0 (the telemetry multiplier's product, the
  telemetry period start and the resonance lane's changed-average checks)
  looked back across a reset of one edge. They now skip those cycles. No
  other test resets for fewer than four edges, so other assertions may hold
  the same assumption.
- `sites1.phase_damp_unlock.2` fails. At the one-site build damping lowers
  the 37.5 MHz tone only from 30.1 to 26.9 codes, so the tracker stays
  locked, as it should, and the case of a ripple falling under the
  amplitude threshold is not reached. The other four builds reach it.
- The lock figure holds with room at the alignment tones: the slowest lock
  after a flag in the `stretch` tests took 3,468 cycles at 6.25 MHz. A sweep of release 1.2's reference model alone, with
  seeds below the tone, where the base of the shifts is one step larger,
  and with the settle count counted in, took up to 13,494 cycles. It was
  not run again on the lock rule of release 1.3. Loop offsets one step
  faster (2, 5 and 9) halved that in the same sweep, but were not adopted,
  because the tests and the sign-off of release 1.2 had been run at the
  present defaults.
- Below the alignment tones no lock time is required, and lock is slow
  where the base is large: at 195 kHz and R = 64 a tracker seeded half a
  spacing below the tone starts one base step higher (K = 11) and took
  753,002 cycles in the unit testbench (`tb_phase.55`), against 106,566 to
  130,440 cycles seeded above at the top level (`stretch.35`).
- A tone beyond the clamp range by less than the reach of the proportional
  term, `2**(30 - KPS)`, can be locked with `F` held just inside its edge,
  because the phase error that carries the rest stays in the good region.
  Such a lock lies inside the lock band, so it is not false, and the unit
  cases of a tone beyond the range (`tb_phase.65`, `.66`) place the tone
  further out, 0.5 and 2.5 spacings past the edge.
- The stretch run at R = 64 and N = 4,096 (`stretch.39`), whose blocks are
  262,144 cycles long, is in `make measure`. It has not been run to its end
  in release 1.3: a run on an earlier state of these trackers was stopped
  after 250,000 cycles, before the sites flagged. The unit testbench checks the same N and R in `make test`
  (`tb_phase.64`).
- The phase delay of 7 cycles counts from the cycle in which a sensor code
  is presented. A sensor whose code describes the voltage at another point
  of its cycle needs `STRETCH_LEAD` adjusted by that offset.
- The unit test of the trackers drives the spectrum input directly, and the
  top-level tests pump a resonance in the harness's PDN model, whose sensor
  codes follow the model's voltage in the same cycle. No test uses a sensor
  with a delay of its own.
- The share proof (`make formal`, `share`) proves the coordinator by
  k-induction at depth 4 at two sockets with every timer at its full length,
  and so has no cover of a raise, which would come only after the start
  quiet time of 264,000 cycles. Its simulation run counts raises, answers,
  reclaims and fills instead.
- Socket 0's member is checked against the grants that the design's
  coordinator gives it, which the harness reads at the coordinator's issue
  port, and the coordinator reference checks those grants on their own.
  The report fields `H` and `D` are judged over a window of three cycles
  around the frame's start, and the member's fall by polling every 500
  cycles, not at the exact edge.
- The coordinator reference takes the edges of the coordinator's issues
  from the design's issue port and checks each issued grant against its
  rules, a missing retry after its slack of about 1,000 cycles, and a leave
  at the eighth unanswered grant within the same slack. It does nothing at
  the edge that clears `ENABLE`, where the specification has the
  coordinator act once more, and `SHARE_HELD_P` is compared only at quiet
  points, so a difference of one edge in it would pass. `share_random` runs
  without the coordinator reference, on the platform checker and the
  members' references.
- The member reference ignores the number field of `SHARE_MEMBER` while its
  applied bit is 0 and never compares bit 9 (a report waits).
- `share_s4_fall_after_pass` logs the phase of the pass at which its grant
  lands but does not check it, and seed 1 lands at phase 0, not the
  intended 2. `share_audit_s4_last_grant` checks that case.
- At the top level a held answer released after its socket's reclaim always
  names a number older than the probe's, so `share_review2_out_answer`
  shows it taken as a report that answers nothing, and a design without
  the fix of S-9 could pass it. Likewise a report from before a member's
  fall can only be the first one after the reclaim, so the step of
  `share_review2_restart_report` with a raise in flight uses a report sent
  after the probe.
- `share_droop` runs the five-cycle bound with frames on the link at one
  site, with DVFS off, so no crossing falls in a voltage ramp with sharing
  on. Some of the edges it aims at (a grant applied, new core grants) are
  taken from the reference model.
- `share_regs_errors` runs at the small build only, with full strobes, and
  writes none of the read-only registers of the sharing region other than
  `SHARE_STRAPS`.
- Sharing tests built without coverage counts print that the other
  sockets' counts could not be merged, because the runner always names a
  coverage file. The tests are not affected.
- The platform checker holds the sockets to the earlier `P` after a
  lowering until `SHARE_HELD_P` reads the new one, so a release that comes
  too early shows only if the grants then exceed the new `P`. The end of
  `share_random` checks that the release comes once the link heals.
- `SHARE_EPOCH`, `SHARE_RETRY` and `SHARE_LOSS` must each be longer than
  the round trip of a grant and its answer, a little over three periods at
  the fabric's latency bound. No `PSLVERR` enforces it, and with shorter
  times a socket in contact leaves it again and again.
- In the capped form of the socket fill a socket of weight 0 gets no share
  above its floor even when it has a want, as the rule gives.
- With two sockets `share_tx` replaces a waiting grant but cannot show the
  rule that a replaced grant keeps its place in the transmit queue, which
  needs three sockets. A request at the exact edge at which a waiting
  report's frame starts is not tested.
- The transmitter's turn-taking between a waiting report and a waiting
  grant is never exercised, because socket 0 sends only grants on the port
  and every other socket only reports.
- The socket straps are untimed in the constraints, because the
  specification requires them to be stable from two cycles before the last
  reset edge until `i_rst_n` falls again. The block does not check that
  rule.
- The protocol model keeps one frame in flight per direction and member,
  fixed demands, equal floors and 2-bit numbers. The case S-11 of the
  review needs eight probes lost in a row at 4-bit numbers, which no
  top-level test runs; the model's run covers it.
- The coordinator proof runs at two sockets and assumes that a report's
  floor equals the coordinator's and that its `H` is at most its socket's
  `C` outside the start quiet time, which the protocol model checks but the
  proof does not.
- The phase scenarios run at the default, sites1, sites16, bins2 and bins16
  builds. The 4- and 64-core builds run the trackers only in the earlier
  scenarios, with the feature off.
- The LDO plant's dropout detector raises the fault pin in the cycle the
  rail falls short, so the first dropout cycle is already inside the fault
  exemption of the per-core rule. With a PDN coupled, the per-core rule
  takes a bypassed core at its regulator's VID, leaving the rail's droop to
  the droop response as the domain rule does, so a dropout shows in the rule
  only if it goes deeper than the trim in force; the fault pin checks of
  `ldo_rail_dropout` catch it. The package resistance of `ldo_rail_hold`
  and `ldo_rail_dropout` is scaled by 32 over the core count, so that every
  build sees a droop of about 1.6 codes, and only one droop shape is tested.
  No directed test has a dropout that starts after the crossing.
- With the window off at N = 64, a lone tone off the bin grid near 0.40 of
  the output rate reads up to 0.32 dB from the reference on a bin half a
  spacing from it, against the requirement's 0.25 dB. The reference
  transforms N x R input samples and so rejects the tone's negative-frequency
  image far more strongly than any N-point transform of decimated samples
  can. In 524 runs of the spectrum testbench by hand, with tones from 0.38 to
  0.40 of the output rate, every even R from 4 to 64 and amplitudes of 50 to
  500 codes, the worst bin read 0.321 dB (R = 52, tone at 0.3986), about the
  same at every R and amplitude, and bins within a quarter of a spacing of
  the tone read within 0.25 dB. `tb_spectrum.13` fails on one such bin
  (0.271 dB at R = 4).
- With the window off the target needs every other line at least 10 dB
  below the tone, a condition that the requirement's sentence does not carry.
  A stronger line moves the tone's bins from the reference by an amount that
  grows with the line and its nearness to the tone, with no bound, in the
  passband and outside it. The lines of `tb_spectrum.14`, 6 to 14 dB above
  the tone elsewhere in the passband, give up to 0.29 dB at N = 64 to 256,
  and the test fails. Runs of the spectrum testbench by hand on a supply
  level of 2,048 codes gave 1.56 dB at N = 64 for a line 14 dB above a tone
  at 0.38 and 0.03 of the output rate from it. A line at 0.6 to 0.8 of the
  output rate, which the decimator removes while the reference keeps its
  side lobe, gave 0.30 dB at the tone's own strength and 2.62 dB at 20 dB
  above it. With the window on every bin of `tb_spectrum.14` read within
  0.071 dB.
- The requirement's accuracy target is not held for tones within one bin
  spacing of DC, and between one and two spacings only where the block
  mean's leakage is 20 dB below the bin. There the error is set by the
  leakage of the supply level into the bin, so it depends on the tone's
  amplitude and phase against that level and has no bound. The
  specification's target counts only tones at least one spacing above DC,
  with that leakage in the floor, and with that floor the test list's grid
  checks 46,369 bins in place of 46,593. The wideband word read up to
  2.97 dB from its reference in probe runs of the spectrum testbench with
  such tones, scored by the project's reference scripts, not committed
  tests.
- The damping target depends on the core model. With throttled work held in a
  backlog of eight cycles it is met with a wide margin. With every throttled
  share of work lost (`resonance.28` in `make measure`, which fails) damping
  gives 3.37 dB with a 19.1% activity cut, and a sweep of the tight settings
  against the damping reference model (not the design) found at best 2.4 dB
  within a 15% cut.
- Capping settling was measured in closed loop at windows of 1 ms to 2.04 ms
  only. Ten windows of the longest setting (64 s) would be 2.6e11 cycles,
  beyond the simulation's reach.
- The capping settling time grows with the gap between the ceiling and the
  load's power, because a limiter that does not set the budget holds its
  integrator at the budget. At the 64 s window an average can stop up to
  98/256 of a power unit short of a constant input. `cap_current` runs its
  current limiter at gains below the recommended ones, and although that
  limiter sets the budget from about the tenth period, its average is still
  rising (38.1 A against a limit of 10 A) when the run ends after 40 periods.
- A limiter enabled at strobe edge `s` restarts from the ceiling at edge
  `s + 1`. No test lands a reset or a thermal trip in the cycle between the
  two edges.
- The positive setup slack of the synthesis tool's own timer holds only
  because synthesis builds for 1,950 ps. Built at the 2,500 ps constraint the
  tool spends every spare picosecond on area, and its timer then read -360 ps
  on the whole design (-157.5 ps at a 2,150 ps build). Figures of single
  paths also move by up to about 250 ps between runs of logic that did not
  change (wk_dvfs read +260.2, +273.0, +107.8 and +364.4 ps in four runs,
  and wk_timebase +245.3 ps before and +91.4 ps on the final RTL of
  release 1.0). On release 1.1 the worst path moved from a decimator lane
  (+110.1 ps) to the timebase (+34.3 ps, from +262.6 ps) with the last RTL
  change, which touched neither unit. On release 1.2 the default build reads
  +120.4 ps, with the timebase at +178.6 ps, and OpenSTA without wires gives
  +594.6 ps.
- The layout runs at reduced sizes only. The default build (543,533 cells on commit c2aa10d) is
  synthesized and timed by `make synth` but not laid out, and so is the
  64-core build (`make synth SYNTH_BUILD=cores64`). The LDO paths are
  therefore timed after layout at 4 cores only, where every domain has at
  most one lane and the held VID takes no minimum. At 32 and 64 cores they
  are timed after synthesis only, with an ideal clock and no wires.
- The port timing assumes that the integrator's registers see the clock
  within the window of this block's flip-flops at each corner (283 to 299 ps
  at WC and 155 to 165 ps at BC on the small build of release 1.2). Inside
  the flow the hold clock carries the fast corner's latency at the slow corner too, so input
  paths get more hold buffers than the slow corner needs. A path between a
  port and a RAM macro, which the tree clocks about 200 ps early, is timed
  with the macro's own clock arrival. The alignment hooks into the stock
  flow's timing repair, and `make pnr` stops if the flow lacks it.
- Hold slack after layout is thin (+7.7 ps and +5.0 ps at BC at the two
  sizes on commit c2aa10d), with a hold uncertainty of 20 ps
  against 50 ps for setup. At WC the snapshot RAM's output path to
  `o_prdata` failed the larger layout's check by 3.4 ps on commit 5059c3f
  and passes by only +4.7 ps on commit c2aa10d (+14.0 ps on commit 72c7c1e),
  a change that comes from the built clock tree, not from the path, so a
  later layout can miss it again.
  The port timing leaves the RAM macros out of the port clock latency,
  which the tree clocks about 250 ps before the latest flip-flop. The run
  on commit c2aa10d took 2,589 and 4,679 hold buffers, the one on commit
  72c7c1e 2,873 and 4,177, the one on commit
  1aa0c53 2,726 and 2,954, the one on commit
  efa2580 1,951 and 3,032, the one on commit 5059c3f 3,053 and 4,209, that
  on the final RTL of release 1.2 1,572 and 3,154, that
  of release 1.1 2,059 and 2,255, a run
  one RTL change earlier 1,595 and 2,910, the run on the final RTL of
  release 1.0 2,024 and 2,831. No repeated run on one RTL was made, so the
  spread is not known.
- Only the router's own DRC is checked. The platform's KLayout DRC was left
  out of `make pnr` because a trial on the small build got through 11 of its
  272 rules in 12 minutes. No LVS was run, and the RAM macros are the
  platform's abstract fake RAMs, which stand in the GDS as empty cells.
- The flow's own timer loads the fast-corner library of a later release
  beside the slow one and passes by the arcs that only the former has, so
  `make pnr` times each corner alone in OpenSTA, which agreed with the flow on
  hold and within 5 ps on setup.
- Every test model of `make test` and `make mutants` is built with Verilator
  and carries coverage counts, which makes the tests about 1.8 times slower
  than plain models. The team simulator ran the whole design 8 to 13 times
  slower than Verilator and writes no coverage counts
  ([tools/README.rst](tools/README.rst)), so it runs only the proof
  testbenches and the gate-level test.
- The builds of a fresh clone are ordered by the build and test times kept in
  `dv/tests/durations.tsv`, which were taken on a loaded machine. The 16-site
  spectrum chain is the longest build. The mutant copies hit the compiler
  cache only when the build folder is inside the tree (the default `build/`).
- The detection reference takes the design's own bin results as input,
  because power words cannot be predicted bit-exactly, so detection is checked
  only as its reaction to those results. It takes the word in force from the
  results too, and checks it against the committed word only for bins that no
  sweep has held since reset. The harness checks the reference model's
  buckets against their depth every cycle, and the design's own credits only
  through the assertion in the bucket and the bucket proof.
- After an apply that changes a bin's word or `ENABLE`, the old flag and
  average stay visible until the first round of the new settings, about one
  block later, and the site flag keeps selecting the tight damping set until
  then.
- The magnitude engine loses accuracy for words below about 0.005 of the
  output rate, under the passband. A bin at word 0 with equal states reads a
  small power rather than -32,768.
- `CLEAR_THRESH` resets to -32,768, so until software programs a clear
  threshold a flagged bin clears only when its average falls to `RES_FLOOR`
  or under.
- The snapshot bound of the specification (every copy of a round ends within
  214 edges of its set events at 16 sites of 16 bins, 7 edges before the next
  round can move an average) is derived by reasoning. Only
  `log_snapshot_bound` checks it: it drives the event sources of release 1.0
  and places the arbiter pointer behind the set events, and reaches 118 of
  150 edges at 16 sites of 8 bins. It does not drive the LDO, phase and
  sharing sources, and its first term cannot be reached, because the
  clear-event sources of the sites that set in a round cannot hold an event
  in that round. Every other run checks only that each snapshot holds its
  round's averages, against the model. No shipped build has 16 sites of
  16 bins.
- A transfer due to complete in the first cycle of reset completes there,
  because the APB outputs are registered, and a write completed there leaves
  no trace. The specification states this. The test cannot observe the edge
  at which a write held over the release takes effect, nor tell a write
  judged in cycle 0 from one judged in cycle 1.
- The budget proof of the allocator runs at 2 cores. At 4 cores, with helper
  invariants on the search pipeline and the lane sums, the induction stayed
  undecided at depths 2 and 3 with bitwuzla, yices and boolector (10 to 15
  minutes each), and abc pdr proved 26 of 53 assertions in 25 minutes. No
  proof covers the event log or the spectrum path, which are checked by
  assertions in simulation.
- The bucket proof runs on wk_damp at 4 cores and 1 site. The unit's own two
  assertions (pulses left while armed, and the tight state following the
  flags) run in simulation only, because the proof's front end does not read
  them.
- Mutant m027 is proved equivalent only while the sweep settings hold during a
  sweep, which the detection region enforces by refusing the writes and
  `a_sweep_cfg_hold` in wk_pcu checks in simulation. The proof's helper
  invariants run only in the top-level harness builds.
- The droop-bound proof holds the settings constant and allows only four gain
  values, at 2 sites and 4 cores.
- The DVFS ports count owed answers, and reset clears the counts. The
  regulators and clock generators must therefore be reset with the block, or
  answer every command before the sequencers are enabled.
- The reference model cannot see the end of an allocation pass whose results
  equal the last one, and accepts either value until a read or an interrupt
  shows it. In `droop_random` the domains spend much of the run in fault,
  because faults are cleared only by random register writes.
- Mutants m011 to m014 of the first release left the table because the split
  of the register file removed their lines, and two drawn in their place (an
  enumeration constant changed to a duplicate) did not build and left it too.
  Generated constant tables are not drawn from. m002 is waived as equivalent
  by reasoning, and m001 and m027 are proved equivalent. m018, waived as
  equivalent at the ports, is now caught by an assertion inside the extra
  site instance that it adds. The top-level mutants run on the one-site build
  to save time. The LDO and phase register changes moved the line of m017,
  so its row now names line 403, where the runner finds the same statement
  as before, and m039 now names line 71.
  Of the six rows drawn on the LDO lines, m034 is proved equivalent, and
  m035, m037 and m039 are caught first by assertions in the design. The
  model comparison also catches m035 and m039 with the assertions off, and
  m037 only in `ldo_held_each`, the test its row names. Of the six rows of
  release 1.2 (m040 to m045), four lie on the phase tracker lines, one on
  the changed lines of wk_droop and one on the phase register block. m040
  is proved equivalent, because the lock test cannot pass at `Iv` = 0. The
  proof script now reads the other RTL files for the modules that the
  proved one instantiates. Budget sharing in release 1.3 added m046 to
  m052, on the lines of wk_share and its register region. m048 changed an
  enumeration constant of the coordinator to a duplicate, which did not
  build, so it left the table and m052 was drawn in its place.
- The Goertzel bank holds its snapshots and its pending, active and snapshot
  coefficient copies in flops, about half of the design's registers. The event
  log's holding registers cost about 64 flops per source.
- Verilator merges the instances of a module in its coverage counts, so a
  line reached at one site, domain or core counts for all of them. The
  refused-write cover point counts every kind of refusal together. Four
  branch points that look reachable are not hit: a lane grant at its
  saturation bit, a DVFS timeout counter at its ceiling, an access in the
  snapshot window past the last slot word and the stuck-sample count at its
  ceiling. Four more points of release 1.2 are not hit, and reasoning, not a
  proof, says that none can be: the phase lane's lock count at its ceiling
  (a count one short of `LOCKN` or `UNLOCKN` already changes the lock bit),
  the upper bound of its frequency range at its ceiling (a seed below 2**30
  plus a range below 2**28 cannot reach 2**32), the loop's hold branch (the
  tracker enters `TRACK` only at a seed, which clears the loop), and the
  default arm of the phase region's read mux. They were not excluded, so
  they count as misses. In the sharing unit and its region nine points are
  not hit: the unanswered count at its ceiling of 15, which the
  specification makes unreachable because a socket leaves at 8; the sent,
  loss and fill-cycle timers at their ceilings, about 2.6 ms without the
  event that restarts them, which no test runs; a raise of 0 or past the
  share width; the second issue of a cycle when the first is not a raise of
  the same socket; the fill's default state arm and a floor and part above
  the share maximum; and the default arm of the sharing region's write
  decode. Only the first was reasoned about, and none was excluded.
- The equivalence proofs take every x of the RTL as don't-care. The RTL reads
  past the end of a few arrays whose size is not a power of two (in wk_decim,
  wk_sweep, wk_telem_period and wk_snapshot), where the netlist may hold any
  value. With x taken as free the reduced build's proof gave no answer within
  900 s.
- The equivalence proofs compare registers freely and one way, and see the
  RAM macros only at their pins. The checker makes no clock-crossing check, so
  the thermal trip synchronizer is not judged by it. Two deliberately broken
  copies of the whole reduced netlist ended without an answer after 850 s to
  1,200 s, while one gate changed in a copy of wk_droop's netlist ended with a
  counterexample (see Sign-off checks). `make equiv-routed` needs `make pnr`
  to have run with the same BUILD.
- The flat netlist of `make synth` is not proved whole. The proof of
  wk_goertzel alone took 633 s on one thread and 6.3 GB.
- `make equiv` proves the routed netlist of one size only, cores4_sites1_bins2
  unless `ROUTED_SIZE` names another. The routed netlist of the larger size
  was proved by `make equiv-routed ROUTED_SIZE=cores4_sites2_bins8`.
- The gate-level test runs without timing, drives known values on every input
  through reset, with the LDO fault pins toggling, and covers reset, fourteen register
  reads, the LDO setpoints and the first-droop path. DVFS commands, LDO
  regulation, faults and events, the spectrum path, allocation, capping,
  damping pulses, the event log, budget sharing and the link run at gate
  level in no test. The gate-level test holds the sharing strap low and
  the link idle.
- The harness's grant check and the per-pass allocation comparison take the
  budget from the capping model, so an error shared by that model and the
  design would pass them.
- The planted faults that show each proof and its simulation check can fail
  were applied to copies and run outside any make target.
- Three earlier scenarios changed with the register map of release 1.1,
  because they read facts of release 1.0 that the specification now changes.
  `regs_reset_values` takes the release in `BUILD` from the register header
  instead of 1.0, and `regs_errors` and `reset_apb_release` probe 0xC000 and
  two holes of the LDO region instead of 0xB000, which the LDO region now
  maps. The gate-level test reads release 1.1 and a reserved region the
  same way, and the sequencer testbench drives its new held-VID input at
  255. The scenario files of `droop_bound`, `droop_random` and `dvfs_ramp`
  gained an LDO option that is off in their earlier runs, and the harness
  drives the LDO fault pins low and checks the LDO ports in every scenario.
  The other earlier tests keep their checks as they were.
- With release 1.2, `regs_errors` and `reset_apb_release` probe 0xD000
  instead of 0xC000, which the phase region now maps, and the gate-level
  test reads release 1.2, the phase reset values and 0xD000. The scenario
  files of `droop_bound`, `droop_random` and `resonance` gained options
  (`phase`, `ldo_rail` and `ldo`) that are off in their earlier runs. The
  other earlier tests keep their checks as they were.
- With release 1.3, `regs_errors` probes 0xD05C and 0xD11C and
  `reset_apb_release` probes 0xE000 in place of 0xD000 and 0xD100, which
  the sharing region now maps, and the gate-level test reads release 1.3,
  three sharing registers and 0xE000.
- The per-core voltage rule exempts a core from the edge its fault pin rises
  until its bypass has lasted `LDO_SWITCH` cycles, so the harness allows the
  two edges of regulator sag before the stall takes effect. The rule also
  holds only while the clock generators are reset with the block, as the
  specification states.
- A second fault of a core that is still pending in the LDO mask gives no
  second event. The specification states this, and the interrupt status bit
  is set at both faults.
- The `ldo` task of the sequencer proof runs two lanes of one domain, with
  the regulator and clock generator owing at most two answers, as the
  earlier sequencer tasks do. The plant's frequency-voltage rule, for which
  the `plant` task holds the table, was not proved again with the lanes. The
  held-VID assertion of the proof checks the proof wrapper's own copy of the
  minimum, not the one in wk_ldo, and a fault planted in wk_ldo's minimum
  fails the lane and bypass assertions of the proof only at the induction
  step, with the base case passing.
- The droop-bound proof with the LDO regulate bits takes about 1.5 times
  the time of the release 1.0 proof (182 to 221 s of one thread against
  129 s, measured on one machine under load). Depth 7 is the least at which
  its induction closes.
- Verilator gives no branch point for two conditional expressions of the
  LDO unit (the lane's allowance and the next pending mask), so the LDO
  branch figure does not count them. The cover point of a droop bypass counts
  every exit from regulation that none of the other causes explains, because
  a lane cannot see the droop level, and each return is counted by the cause
  that ended regulation only.
- The clock-generator plant of the harness has no reset, so `ldo_spec_reset`
  sets the generators' ratio itself at the reset, and the harness compares
  its trim in force with the model's only while reset is released. In reset
  cycles only the per-core rule itself is judged.
- `ldo_rise_fall` checks the order of rail, bypass, frequency and regulation
  with slack of four and eight samples, while the model comparison at every
  edge checks the exact edges. `ldo_empty` checks that empty domains hold a
  held VID of 255 and issue no commands, which they also do with LDO control
  off.
- Several rules of the specification that are stated exactly have no test
  that drives them to their edge, although the reference model follows
  each: the edges at which `SHARE_CONTACT` and `SHARE_FLOOR` set their
  interrupt status (no test enables bits 13 or 14), the cycles in which a
  DVFS accept or response timeout meets its answer, a status bit set again
  by an event dropped at a full holding register, a site disabled and
  enabled again with `STUCK_LIMIT` set, and a domain left unsupported by a
  VF table committed while the sequencers are disabled, whose check
  excuses the domain but does not ask for support from the completion of
  its first frequency command. The cycle-based harness cannot drive a pin
  pulse shorter than two clock periods or a strap change inside the
  setup time of the last reset edge. No check flags a grant whose
  `VALUE` is below its own `F`.
