Test plan
=========

Winkler-PCU is checked at two levels. The top-level harness ``wk_sim`` runs
the whole block in closed loop with plant models of the supply, the cores, the
regulators and the clock generators. A transaction-level reference model,
written from the specification alone, follows every port at every edge and
reports each output that differs from it. The allocator and the DVFS
sequencers, which carry the hardest rules, also have testbenches of their
own. Every run has assertions on, starts from a random register state with a
fixed seed, and ends on a cycle watchdog if it hangs.

The test list is in ``dv/tests/test_list.d``. You run it with ``make test``,
which prints a line per test and a closing count.

Checks in every run
-------------------

.. list-table::
   :header-rows: 1

   * - Check
     - Where
   * - ``o_core_throttle``, ``o_clk_stretch``, every APB response and
       ``o_irq`` equal to the model at every edge
     - reference model
   * - Grants, boost acknowledges and targets equal to the exact allocation,
       once per period and within 1,000 cycles of the strobe
     - reference model
   * - Each DVFS command is the one the decision rules give, within four
       cycles, and none is issued where the rules forbid it
     - reference model, ``dvfs`` testbench
   * - No domain's frequency above what its voltage supports, on the plant
     - harness, every cycle
   * - Grants never sum above the budget
     - harness, every cycle, and an assertion in the allocator
   * - Command valid and payload stable until ready
     - harness and assertions
   * - Every threshold crossing throttled within five cycles
     - reference model, ``droop_bound``, and an assertion in the sense lane

Top-level scenarios
-------------------

.. list-table::
   :header-rows: 1

   * - Scenario
     - What it exercises
   * - ``droop_sites``
     - Every site and both comparators, at every build
   * - ``droop_hysteresis``
     - Trip and release points
   * - ``droop_escalation``
     - Hold, escalation and release timing, including a steady level-2 input
       that must hold level 3 without oscillating
   * - ``droop_conflict``
     - Two sites demanding different levels of one domain
   * - ``droop_bound``
     - Latency of every crossing, with its histogram
   * - ``droop_during_ramp``
     - A droop while a voltage command is in flight, with the reference at
       the lower value
   * - ``droop_reset``
     - Reset in mid-droop and an access in the first cycle after it
   * - ``droop_random``
     - Random droop traffic checked cycle by cycle
   * - ``sense_faults``
     - Missing and stuck samples and their recovery
   * - ``regs_reset_values``, ``regs_errors``, ``regs_w1c_race``,
       ``regs_counter``, ``regs_timestamp``, ``irq_basic``
     - Register map, every ``PSLVERR`` case, set-versus-clear races,
       counters, the timestamp copy and the interrupt
   * - ``reset_first_access``, ``reset_mid_apb``
     - An access in cycle 0, and a reset during a transfer
   * - ``dvfs_ramp``
     - Full ramps both ways, retargets mid-ramp, back-pressure
   * - ``dvfs_reset_midramp``
     - Reset in mid-ramp with the plant kept at the top level
   * - ``dvfs_errors``
     - Errors and timeouts, fault clear, and a late answer after the clear
   * - ``dvfs_stray``
     - Responses with nothing outstanding
   * - ``vf_table_protect``, ``vf_commit_then_enable``
     - VF-table writes and commits while enabled, and the hold-off of the
       sequencers until the table is applied
   * - ``alloc_idle_core``, ``alloc_random``, ``alloc_scaled``
     - One idle core per domain, random settings over many periods, and a
       budget below the sum of minimums
   * - ``cores4_empty_domains``
     - Empty domains at ``NUM_CORES = 4`` never see a command

Unit testbenches
----------------

``dv/tb/alloc`` compares every pass of ``wk_alloc`` with an independent exact
implementation at 4, 32 and 64 cores: random settings, budgets below the sum
of minimums, zero demand, weight 0, every core boosting, boost rotation, one
idle core per domain, and the case of one heavy core among light ones that
must not run ahead of its fluid share. It logs the length of every pass.

``dv/tb/dvfs`` drives ``wk_dvfs`` against responders with random
back-pressure, delays, errors, missing answers, late answers and stray
responses, and checks each command, each fault, the status, the stray count
and the nominal VID against a checker written from the specification.

Planned tests of later units
----------------------------

These tests belong to units that are not built yet. They are listed here so
that the rules settled for those units are tested when the units land.

.. list-table::
   :header-rows: 1

   * - Test
     - What it must show
   * - Spectrum accuracy
     - Bin power within 0.25 dB of a NumPy FFT of the same codes, for every
       block length and decimation ratio, tones across the passband including
       0.375 and 0.40 of the output rate, and a tone exactly between two bins
   * - Folded tone
     - A tone above the output band (62.5 MHz at R = 4) raises no bin and no
       flag
   * - Settings change mid-block
     - A bin reprogrammed mid-block and a block length changed from 4,096 to
       64, checking the last old block and the first new one
   * - Sweep with dwell 1
     - Every sweep point against the reference
   * - Snapshot slots
     - Every slot filled with the log unread, the no-snapshot flag and
       counter, and no slot reused before software releases it
   * - Stuck sensor while flagged
     - Resonance flags frozen while a site is in fault
   * - Damping at resonance
     - Ripple at a Q 6 resonance lowered by 6 dB with at most 15% less
       delivered activity, and no bucket above its depth
   * - Capping step
     - The short-window average within 3% of its limit within ten windows

Cover points
------------

Each scenario prints what it reached. The points that the suite must reach
are every site level and domain level, escalation to level 3 from level 1 and
from level 2, a release from every level, each fault cause, each decision rule
of the sequencers, a retarget while each kind of command is in flight, a
scaled pass, a pass with every core boosting, and each ``PSLVERR`` case.
Coverage is not yet collected by a make target.

Deliberate test bugs
--------------------

``dv/mutants/mutants.tsv`` holds one-line faults drawn with ``shuf`` by
``dv/mutants/draw`` and applied to copies of the tree by ``make mutants``.
The requirement is 30 across the units, half in control logic. Each built unit
received its share of the 30 in proportion to its lines of logic, with each
unit not yet built counted at the average size of the built ones (about 5,500
lines in all). That gave the sense unit 2, droop 1, allocation 4, DVFS 3 and
registers 4. The other 16 rows are drawn as the later units land. A surviving
fault is proved equivalent with ``dv/mutants/prove`` where the equivalence
checker can match the design, and waived with a reason otherwise.
