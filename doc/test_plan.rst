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
   * - Damping pulses in ``o_core_throttle``, and every bucket within its
       depth
     - reference model, and an assertion in the bucket
   * - The budget of every pass from the capping model, and telemetry and
       capping registers
     - reference model
   * - Detection flags and averages, taken from the design's own bin results
       because power words cannot be predicted bit-exactly
     - reference model
   * - Spectrum settings, status, tags and block count (not the power words)
     - reference model
   * - No accumulator of the decimator or the Goertzel bank overflows
     - assertions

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

Spectrum path
-------------

``dv/tb/spectrum`` drives ``wk_decim`` and ``wk_goertzel`` together, at 16
sites of 16 bins and at smaller sizes, from inputs that ``dv/spectrum``
generates, and compares every bin and wideband result with a NumPy transform
of the same codes. It also checks the strobes, the block and apply timing, the
tags, the result order and the invalid blocks. The top-level spectrum
scenarios program the same path through the registers.

.. list-table::
   :header-rows: 1

   * - Test
     - What it exercises
   * - ``tb_spectrum.1`` to ``.8``
     - The accuracy grid: every block length at the ratios of its steps and
       every even ratio with short blocks, tones at 0.375 and 0.40 of the
       output rate and between two bins, window on and off, and applies in
       mid-block
   * - ``tb_spectrum.11``, ``spectrum_fold``
     - Tones above the output band at every ratio, and equal tones at
       37.5 MHz and 62.5 MHz at R = 4
   * - ``tb_spectrum.12``
     - Full-scale tones over 4,096 samples with the accumulator assertions on
   * - ``tb_spectrum.13``
     - Tones off the bin grid with the window off (a known issue)
   * - ``spectrum_tones``, ``spectrum_commit``, ``spectrum_reprogram``,
       ``spectrum_apply_edges``
     - Accuracy at every build, refused writes while a commit is pending,
       4,096 to 64 in mid-block, and commits placed around ``L_APPLY``
   * - ``tb_spectrum.21`` to ``.24`` (``make measure``)
     - Every block length at every even ratio

Detection, damping and the event log
------------------------------------

.. list-table::
   :header-rows: 1

   * - Test
     - What it exercises
   * - ``resonance``
     - The package PDN at a Q 6 resonance in closed loop with cores whose
       vector loop sits on it, damping off and then on, ripple and delivered
       activity
   * - ``resdet_noise``, ``resdet_stuck``
     - No flag on noise at every build, detection latency on a tone, and a
       stuck sensor while a site is flagged
   * - ``sweep_dwell``
     - Sweeps with dwell 1 and 3, every point against the spectrum reference
   * - ``damp_peak``, ``damp_droop``, ``damp_conflict``, ``damp_reset``
     - Buckets at their peak rate with every credit checked against its
       depth, a droop during damping, a flagged site and a drooping site on
       overlapping domains, and reset with pulses running
   * - ``log_sources``, ``log_slots``
     - Simultaneous events from many sources, a full log, every snapshot slot
       taken with the log unread, popped slots kept until release, and a read
       that waits on copy writes

Telemetry and capping
---------------------

.. list-table::
   :header-rows: 1

   * - Test
     - What it exercises
   * - ``telem_basic``, ``telem_energy_carry``
     - Estimates and temperature flags, and the package energy read across
       its carry
   * - ``cap_random``, ``cap_current``, ``cap_below_min``
     - Random limits with each input binding in turn, the current limit
       binding alone, and a limit below the sum of minimums
   * - ``cap_thermal_ramp``, ``cap_reset``
     - A thermal trip during a DVFS ramp, and reset during a period close
   * - ``cap-step`` (``make measure``)
     - The short-window average after a load step, at several limits, steps
       and windows down to 1 ms

Cover points
------------

Each scenario prints what it reached. The points that the suite must reach
are every site level and domain level, escalation to level 3 from level 1 and
from level 2, a release from every level, each fault cause, each decision rule
of the sequencers, a retarget while each kind of command is in flight, a
scaled pass, a pass with every core boosting, and each ``PSLVERR`` case.
Line, branch and cover-point coverage is not yet collected by a make target.

Deliberate test bugs
--------------------

``dv/mutants/mutants.tsv`` holds one-line faults drawn with ``shuf`` by
``dv/mutants/draw`` and applied to copies of the tree by ``make mutants``.
The requirement is 30 across the units, half in control logic. Each unit's
share follows its lines of logic, less what the units of the first release
had already drawn. A surviving fault is proved equivalent with
``dv/mutants/prove`` where the equivalence checker can match the design, and
waived with a reason otherwise.
