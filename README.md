# Winkler-PCU

Winkler-PCU is a droop-response and power-capping controller for a CPU of 32
cores in eight voltage-frequency domains, written in SystemVerilog for one
400 MHz clock on ASAP7. It watches a supply sensor at every site, throttles
the cores of the affected domains within five cycles of a first droop, divides
a package power budget among the cores once every 10 us by weighted max-min
sharing, and steps each domain's voltage and frequency through its regulator
and clock generator in a safe order. Software reaches it over APB4.

The ports and registers are specified in [doc/interface.rst](doc/interface.rst),
and the C register header is [sw/wk_pcu_regs.h](sw/wk_pcu_regs.h). The review
findings and the tests that cover them are in
[doc/design_review.rst](doc/design_review.rst), and the test plan is in
[doc/test_plan.rst](doc/test_plan.rst).

## Block diagram

```
                 +------------------------------------------------------------+
 i_sense_code -->| wk_sense --site level--> wk_droop --level per core--------+--> o_core_throttle
 i_sense_valid   |  (per site: calibrate,      (per domain: max over     |   |--> o_clk_stretch
                 |   fault, 2 comparators)      sites, hold, escalate)   |   |
                 |      ^ nominal VID                                    |   |
                 |      |                                                |   |
 i_core_req_level|  wk_dvfs <--target level-- wk_alloc <--budget---+     |   |
 i_core_boost_req|  (8 sequencers)            (water fill, boost,  |     |   |--> o_core_grant
                 |   |  ^                      targets)            |     |   |--> o_core_boost_ack
                 |   v  |                         ^ period start   |     |   |
 regulators  <-->|  VR and CG command ports    wk_timebase     wk_regs <-----+--- APB4, o_irq
 clock gens  <-->|                                           (registers,     |
 i_therm_trip -->| wk_sync ------------------------------->   commits, irq)  |
                 +------------------------------------------------------------+
```

## Features

Built and tested in this release:

- Eight sensor sites (1 to 16 by parameter), each with offset and gain
  calibration, missing and stuck sample detection with recovery, and two
  first-droop comparators with hysteresis against a reference that follows the
  domain's stored nominal voltage.
- Per-domain throttle levels 0 to 3 with programmable escalation and hold,
  conflicting sites resolved to the highest request, clock-stretch requests,
  and a five-cycle bound from sample to throttle.
- Weighted max-min allocation of the budget with minimum guarantees,
  proportional scaling of the minimums, boost admission in rotating order, and
  a target level per domain. Empty domains are parked.
- Eight DVFS sequencers with ordered voltage and frequency steps, retargets,
  accept and response timeouts, error handling, stray-response counting and
  resynchronization after enable or fault clear.
- APB4 register file with a loop-group commit and a separate VF-table commit,
  sticky status, counters and an interrupt.

Not built in this release: the decimator, the Goertzel bank, resonance
detection and sweep, damping, telemetry, capping and the event log. Their
register regions are reserved, and the rules already settled for them are in
the specification.

## Using it

Every check runs from the Makefile. The tools each step uses, and their
versions, are listed in [tools/README.rst](tools/README.rst).

| Command | What it does |
|---|---|
| `make lint test elab mutants` | The test command, as CI runs it. |
| `make lint` | Lint of all seven builds with Verilator -Wall and slang. |
| `make test` | Unit testbenches and top-level scenarios, assertions on, random initial state. |
| `make elab` | Structural check: no latch, loop, undriven or multiply driven net. |
| `make mutants` | Runs the deliberate test bugs of [dv/mutants/mutants.tsv](dv/mutants/mutants.tsv). |
| `make formal` | SymbiYosys proofs under dv/formal. Not in CI. |
| `make synth` | Synthesis of the default build at the slow corner. Not in CI. |

The harness runs one scenario at a time, for example
`build/sim_default/wk_sim --scenario droop_random --seed 3`.
`wk_sim --list` names them all.

## Measured results

Figures from the default build unless a row says otherwise, on the tree as
committed, with the make target that measured each.

| Figure | Requirement | Measured | Target |
|---|---|---|---|
| Sample crossing a threshold to throttle at every core of the domain | at most 5 cycles | 5 edges, counting the sampling edge, on every one of 5,986 crossings; the same on sites1, sites16 and cores64 | `make test` (`droop_bound`) |
| Allocation pass, strobe to grants | inside the 1,000-cycle period sequence | 261 cycles at 64 cores, 229 at 32, 147 at 4 | `make test` (`tb_alloc_*`) |
| Unit and top-level tests | all pass | 93 passed, 0 failed, 2 min 39 s on 8 cores | `make test` |
| Lint | clean on every build | 7 builds clean in Verilator -Wall and slang | `make lint` |
| Latches, loops, undriven or multiply driven nets | none | none | `make elab` |
| Deliberate test bugs | every one killed or proved equivalent | 13 rows: 11 killed, 1 proved equivalent, 1 waived as equivalent | `make mutants` |
| Size at the slow corner | none given | 59,303 cells (14,220 registers), 8,289.7 um2 | `make synth` |
| Setup slack at 2.5 ns, slow corner | no negative slack | -214.9 ps by the synthesis tool's own timer, on droop stage 2; +260.6 ps by OpenSTA on the same netlist with an ideal clock | `make synth` |
| Hold slack, fast corner | no negative slack | -18.7 ps before any hold repair | `make synth` |
| Five-cycle bound, proof | proved | proved by k-induction at 2 sites and 4 cores | `make formal` (`droop`) |
| Sequencer ordering, proof | proved | command rules proved by k-induction; the plant's frequency-voltage rule to a depth of 20 cycles only | `make formal` (`dvfs`) |
| Grant sum within the budget, proof | proved | undecided within the 1,800 s limit, so the job fails | `make formal` (`alloc`) |

The spectrum accuracy, damping and capping targets belong to units that are
not built, so they were not measured. Place and route, equivalence of a
netlist, gate-level simulation and coverage were not run.

## Known issues

- Droop stage 2 misses 2.5 ns by 214.9 ps in the synthesis tool's own timer
  after two attempts (a second preparation stage for the calibration constant,
  then radix-4 partial products with the constant as one more row). OpenSTA
  gives +260.6 ps on the same netlist, and the layout was not run to settle it.
- Hold slack at the fast corner is -18.7 ps before hold repair, which only
  the router's flow performs. Not run.
- The allocator's budget proof does not finish. Its base case passes to depth
  12, and the induction step and the one-pass bounded check time out, so
  `make formal` fails on it.
- The sequencer proof checks the plant's frequency-voltage rule only to 20
  cycles, too short for a case with two timeouts (about 25 cycles). Those cases
  are run in the `dvfs` testbench and `dvfs_errors`.
- The droop-bound proof holds the settings constant and allows only four gain
  values, at 2 sites and 4 cores. Other gains are covered by simulation only.
- The DVFS ports count owed answers, and reset clears the counts. The
  regulators and clock generators must therefore be reset with the block, or
  answer every command before the sequencers are enabled.
- An allocation pass takes 261 cycles at 64 cores, above the architecture's
  estimate of about 170 but inside the period sequence.
- The reference model cannot see the end of an allocation pass whose results
  equal the last one, and accepts either value until a read or an interrupt
  shows it. Its four-cycle issue check on DVFS commands starts only once both
  ports are free and no answer is owed.
- `droop_random` never enables the sequencers, so reference moves under
  random droop traffic are exercised only by `droop_during_ramp`.
- Mutant m003 was removed from the table because it indexes a ninth domain,
  which slang refuses to elaborate. Mutant m012 first named
  `regs_reset_values`, which does not read `COMMIT` while a commit is pending;
  it now names `regs_commit_edges`, which kills it. Mutant m002 (a reset value
  that the site enable masks for two edges) is waived as equivalent because the
  equivalence checker cannot match the changed register.
- Line and branch coverage have no make target yet. One unit-testbench run
  each gave 98% of the lines of `wk_alloc` and 100% of `wk_dvfs`.
- Not built: the decimator, the Goertzel bank, resonance detection and sweep,
  damping, telemetry, capping and the event log. `wk_sim --scenario resonance`
  and `--scenario cap-step` say so and fail. The 0.25 dB, 6 dB and 3%
  targets are therefore unmeasured.
- `make pnr` and a gate-level run do not exist yet.
