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
   * - Every core's LDO plant voltage plus its trim in force supports its
       domain's ratio, with the trim in force worked out from the ports and
       the settings written and equal to the model's; with a PDN coupled to
       the LDO rails, a regulating core at its own voltage and a bypassed
       core without the rail's droop below its VID
     - harness, every cycle
   * - A regulating lane never raises its setpoint, and every bypass lasts
       ``LDO_SWITCH`` cycles
     - harness, every cycle, and the model
   * - ``o_ldo_regulate``, ``o_ldo_vid``, the LDO registers and the held-VID
       wait of the sequencers as the lane rules give them
     - reference model
   * - Grants never sum above the package budget of the pass that produced
       them, as the capping model gives it in the cycle the pass starts, and
       change at most once after each strobe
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
   * - ``droop_vr_offered``
     - A site of the domain crosses the first threshold, then the second,
       and both at once, while the regulator holds its ready low on a
       voltage command, once on a raise and once on a lower. Every core of
       the domain must throttle within five edges of the sample against the
       lower of the two VIDs, the frequency-voltage check must have run at
       every edge, and each command must complete with its VID known once
       the regulator takes it
   * - ``droop_reset``
     - Reset in mid-droop and an access in the first cycle after it
   * - ``droop_random``
     - Random droop traffic and droop-register writes checked cycle by cycle,
       with the sequencers running and every domain retargeted at random.
       The regulators and clock generators take commands at random, after a
       delay or at once, slew slowly, and sometimes answer late or with an
       error, so that crossings land on offered and accepted commands, on
       ramps and on timeouts, and software clears the faults at random. The
       frequency-voltage check must have run at every edge. The run prints
       where the droops landed and fails if none fell on an offered
       voltage command, a voltage ramp, a clock command or a timeout
   * - ``sense_faults``
     - Missing and stuck samples and their recovery
   * - ``regs_reset_values``, ``regs_errors``, ``regs_w1c_race``,
       ``regs_counter``, ``regs_timestamp``, ``irq_basic``
     - Register map, every ``PSLVERR`` case, set-versus-clear races,
       counters, the timestamp copy and the interrupt
   * - ``reset_first_access``, ``reset_mid_apb``
     - An access in cycle 0, and a reset during a transfer
   * - ``reset_apb_release``
     - Each rule of APB access around reset, with a master that is not reset
       with the block and random reset lengths of 1 to 6 cycles, in three
       rounds. Reads of ``ID``, ``DROOP_ESC_TIME`` and ``TIMESTAMP_LO`` and an
       unmapped read are set up in reset and held over the release, as are a
       write of ``IRQ_ENABLE`` and one with ``PSTRB`` 0x3. Reads of ``ID``
       and ``DROOP_ESC_TIME`` have their wait state cut by reset. A write of
       ``IRQ_ENABLE`` (also with ``PSTRB`` 0x1) and a read complete in the
       first reset cycle. A held write and a held read are cut again by a
       reset in cycle 1 and in cycle 2. Reads of ``ID`` and ``TIMESTAMP_LO``
       and a write of ``IRQ_ENABLE`` are set up in cycle 0. ``PREADY``,
       ``PSLVERR`` and ``PRDATA`` are compared with the model at every cycle,
       and the scenario checks them too, from the setup cycle to the cycle
       after the completion, against the values the rules give. Every
       register touched is read back afterwards. The edge at which a held
       write takes effect is not observed, because the next read is judged
       in cycle 4 at the earliest and the interrupt status is 0 after reset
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
   * - ``ldo``
     - The lane table printed through a rise and a fall, with every settled
       lane read back
   * - ``ldo_rise_fall``
     - The order of a rise (rail, response, rising lanes in bypass for
       ``LDO_SWITCH`` cycles while the sequencer waits on the held VID, then
       the frequency) and of a fall (frequency, voltage command, setpoints
       down without bypass), with mixed trims, at 4, 32 and 64 cores
   * - ``ldo_trim``
     - Trim increases and decreases, at the floor, at the edge of re-entry
       into regulation and in mid-ramp, at 4, 32 and 64 cores
   * - ``ldo_floor``
     - The floor clamping at level 0, headroom at and one below its limit,
       and a rise with clamped setpoints that must complete, at 4, 32 and
       64 cores (L-3)
   * - ``ldo_reset``
     - Reset in mid-ramp with lanes regulating, and LDO accesses in the first
       cycle after reset, at 4, 32 and 64 cores. The LDO plant reaches the
       rail at once here, because reset returns ``LDO_SWITCH`` to 0 and the
       per-core rule is not kept over a reset for a slower LDO
   * - ``ldo_empty``
     - At ``NUM_CORES = 4`` the empty domains hold 255 and issue nothing
   * - ``ldo_random``
     - Random trims, enables, settings, droops, fault pins, clears and levels
       against the model, at 4, 32 and 64 cores
   * - ``dvfs_ramp`` with ``--opt ldo=1``
     - The DVFS ramps with LDO control on and mixed trims, about one core in
       eight left in bypass by its own enable
   * - ``ldo_droop_ramp``
     - A first droop with no hold in a one-level voltage raise, placed so
       that the droop bypass starts 15, 12, 11, 8, 4, 2 or 1 edges before the
       regulator's answer, at it, or one edge after it, and ends two edges
       after the answer. Then a fault cleared, a core's ``LDO_CORE.ENABLE``
       and the global ``LDO_CTRL.ENABLE`` toggled, and a DVFS fault cleared
       with a resync shorter than ``LDO_SWITCH``, each around the answer of
       a raise. Every lane must regulate again exactly at the edge the lane
       rules give. After the resync, whose end the scenario does not
       predict, it must only not regulate before ``LDO_SWITCH`` edges of
       bypass. The frequency command of the raise must wait until every lane
       of the domain has served its bypass, and the held VID read just after
       a global disable must still be the rail VID. The per-core rule must
       have judged every core at every edge. At 4, 32 and 64 cores (L-1)
   * - ``ldo_fault``
     - Fault pins of regulating cores: the throttle is 3 from the fault edge
       until the bypass has lasted ``LDO_SWITCH`` cycles, exactly, and the
       lane stays in bypass with its ``LDO_FAULT`` bit set until the clear.
       ``o_irq``, ``IRQ_STATUS.LDO_FAULT`` and one log entry whose ``TIME``
       is the edge after the fault edge. A clear with the pin held high, a
       clear one edge before and at the first edge that sees the pin low, a
       clear at the fault edge itself, faults 2, 4, 11, 12 and 15 edges into
       a bypass begun by a trim decrease, a fault in a served bypass and a
       fault with ``LDO_SWITCH`` 0. At 4, 32 and 64 cores (L-4)
   * - ``ldo_fault_log``
     - Two thirds of the cores (all four at ``NUM_CORES = 4``) fault at one
       edge while sensor faults at every site and spaced stray responses keep
       the arbiter busy, then eight cores (four at ``NUM_CORES = 4``) fault
       at consecutive edges from the highest down, then every chosen core
       faults with the log three entries short of full. Every fault is
       logged once, in core order for the faults of one edge, ``LOG_DROP`` is
       unchanged while the log has room, and at the full log only the
       lowest cores are logged and the rest counted. At 4, 32 and 64 cores
       (L-5)
   * - ``droop_bound`` with ``--opt ldo=1``
     - The crossings of ``droop_bound`` with running sequencers at the boot
       VID and mixed trims, with droop level 1, and also 2 on the default
       build. Every core that regulates when a crossing is sampled must be
       in bypass after the same edge as its throttle, within five edges. The
       run prints the bypass latency histogram and its worst case
   * - ``droop_random`` with ``--opt ldo=1``
     - ``droop_random`` with random LDO settings and lanes, LDO register
       traffic (settings, trims, enables, fault clears and status reads) and
       fault pins of 1 to 199 cycles, against the model and the per-core
       rule at every edge
   * - ``droop_random`` with ``--opt ldo=1 --opt ldo_rail=1``
     - The same with the LDO rails on a package PDN of their own driven by
       the cores' current and fault on dropout, so that lanes also fault
       when their rail falls short. The per-core rule must judge every core
       at every edge and some regulating lane must drop out. At 4, 32 and
       64 cores (L-3)
   * - ``ldo_rail_hold``
     - A first droop on the 37.5 MHz, Q 6 package PDN with the LDO rails
       coupled, every core stepping from idle to full activity. Its depth
       at the rail before the edge-5 bypass is measured in a calibration
       droop, and ``LDO_HEADROOM`` is set to the dropout plus that depth.
       Every regulating lane of the watched domain holds its setpoint,
       bypasses at edge 5 beside its throttle and raises no fault, and the
       per-core rule judges every core at every edge. At 4, 32 and 64 cores
       (L-3)
   * - ``ldo_rail_dropout``
     - The same droop with ``LDO_HEADROOM`` one code short: the lanes at
       that trim drop out and raise their pins in their dropout cycles
       exactly, stall from the fault edge until their bypass has lasted
       ``LDO_SWITCH`` cycles, keep their sticky bits, are logged once each
       in core order and raise ``o_irq``; a lane at a deeper trim does not
       fault. The per-core rule judges every edge with the dropout cycles
       exempt. At 4, 32 and 64 cores (L-3)
   * - ``resonance`` with ``--opt ldo=1``
     - The resonance run of ``resonance.11`` with LDO control on at mixed
       trims and ``LDO_HEADROOM`` 8, the LDO rails coupled to the loop's
       PDN and fault on dropout: the damping target and the per-core rule at
       every edge
   * - ``ldo_rail_selftest``
     - The coupled LDO plant and the per-core rule fed with planted rail
       drops: a dropout with its pin high in the first short cycle passes
       as exempt, the same dropout with no pin must be reported, and a
       bypassed core on a drooping rail must not be
   * - ``ldo_spec_dvfs_disable``, ``ldo_spec_switch``, ``ldo_spec_reset``,
       ``ldo_spec_held``, ``ldo_spec_refault``
     - Directed cases at their exact edges, at 4, 32 and 64 cores: a DVFS
       disable with lanes regulating and with a command outstanding,
       ``LDO_SWITCH`` lowered and raised in a bypass, a reset with the clock
       generators reset too on a plant that takes the whole switch time,
       ``LDO_HELD_VID`` around the end of the switch time after a disable,
       and a second fault of a core still pending in the LDO mask
   * - ``ldo_held_each``
     - Each core in turn the only enabled lane of its domain, and the first
       and last core of each domain beside lanes held at the floor:
       ``LDO_HELD_VID`` before and during a one-level rise, and the
       frequency command held until that core's bypass has lasted
       ``LDO_SWITCH`` cycles, at 4, 32 and 64 cores
   * - ``ldo_clip``
     - On a VF table with VIDs of 40 to 82, trims above the nominal VID clip
       the setpoint at 0, with the floor below, at and above the headroom
       limit, through a rise and a fall, at 4, 32 and 64 cores
   * - ``ldo_selftest``
     - The per-core rule and the bypass checks of the harness fed with
       fabricated samples. A core at its setpoint with the trim that setpoint
       was made from, and one in the first ``LDO_SWITCH`` cycles of a bypass
       with its last trim in force, must pass. A smaller trim than the
       setpoint needs, regulation again after three bypass cycles with
       ``LDO_SWITCH`` 8, a setpoint raised while regulating, and a core still
       below the rail after ``LDO_SWITCH`` cycles must each be reported. A
       faulted core that sags inside its exemption must not be reported

The LDO plant of the harness sits on the regulator plant's rail unless a
scenario couples a PDN model to it. The ``ldo_rail_*`` scenarios,
``droop_random`` with ``--opt ldo_rail=1`` and ``resonance`` with
``--opt ldo=1`` do: each rail is then the regulator's voltage less the
package droop and the local drop of its domain, and a regulating LDO short
of its setpoint plus the dropout loses regulation and raises its fault pin
in that cycle. The tests are in ``dv/tests/test_list.d/ldo_rail.txt``. The
per-core rule leaves the rail's droop under a bypassed core to the droop
response, as the domain rule does (see the harness guide). The other LDO
scenarios keep the plant on the regulator's VID.

Phase registers, reset and lock events
--------------------------------------

These scenarios drive the phase trackers with a tone on the sensor codes of
each site (bin 0 at 25 MHz on even sites, the middle bin on odd ones, short
blocks of 64 at ``R = 4``) and check the registers, reset and the lock
events against the specification's "Phase-aligned clock stretching"
section, beside the reference model.

.. list-table::
   :header-rows: 1

   * - Scenario
     - What it exercises
   * - ``phase_regs_access``
     - Reset values, unmapped holes and site words, read-only writes,
       strobes, unused bits, and the loop settings locked by ``ENABLE``, at
       1, 8 and 16 sites and 2 and 16 bins
   * - ``phase_regs_stretch``
     - Lead and width changed under a locked tracker: window centre, run
       length and duty, and no stretch on other domains, at 1, 8 and 16 sites
   * - ``phase_reset``
     - Reset while locked and with lost events waiting, with APB transfers
       set up in cycle 0, at 1, 8 and 16 sites
   * - ``phase_events``
     - Lock gained and lost at one edge by a disable and by sensor faults
       under a busy arbiter, at 1, 8 and 16 sites and 2 and 16 bins
   * - ``droop_bound`` with ``--opt phase=1``
     - The five-edge bound of the throttle and the reactive stretch with the
       trackers locked, at 1, 8 and 16 sites and with a lead and a wider
       window
   * - ``phase_random``
     - Random settings, enables, tones, stuck sensors and level steps over
       150,000 cycles against the model, at 8 and 16 sites and 16 bins
   * - ``phase_model_check``
     - A second model fed the outputs with faults planted in the stretch,
       the read data and ``PSLVERR`` while every tracker is locked must
       report each one, at three tones and at the sites and bins builds

The random scenario sticks sensors but never drops the valid bit, so it
does not exercise the missing condition. In ``droop_bound`` with ``--opt phase=1`` the tone stops
while a site crosses, so the trackers are disturbed at every crossing and
some lose lock during the run, which the run reports.

Budget sharing between sockets
------------------------------

The sharing scenarios run several instances of the top level in one
``wk_sim``, one per socket, joined by a fabric model of the sideband link
(see the harness guide, "Sockets and the sideband link"). Each socket keeps
its own plants, reference model and checks, so every per-socket check of this
plan also runs with sharing on. A platform check adds up the grants at
``o_core_grant`` of every socket at every edge and compares the sum with
``P``, or with the earlier ``P`` after a lowering until the table is held to
the new one. The small build (4 cores, 1 site, 2 bins) runs eight sockets and
``sockets2`` runs two. The tests are in ``dv/tests/test_list.d/share.txt``.

.. list-table::
   :header-rows: 1

   * - Scenario
     - What it exercises
   * - ``share_fabric_selftest``
     - The frame CRC against a table-driven CRC and the check value of the
       CRC family, the frame fields, and the fabric's order, loss, bit errors,
       cuts and back-pressure, without the design
   * - ``sockets``
     - One socket at the small build and two at ``sockets2``
       (``NUM_SOCKETS`` = 2): the start quiet time, the probes, contact, and
       every ``S`` against the reference fill, printed per epoch. Eight
       sockets, ``NUM_SOCKETS`` at the small build, run in ``share_exact``
   * - ``share_exact``
     - Every ``S`` equal to the reference weighted max-min fill in the second
       and third epochs after each demand change, with every link up
   * - ``share_adapt``
     - Demand steps at one socket: every ``S`` at its new value within three
       epochs at the default epoch, with a latency up to a period and no
       loss, and the time at 10% loss in ``make measure``
   * - ``share_contact``
     - A member cut in both directions, toward socket 0 only and away from it
       only: ``S`` and ``H`` at the floor in time, the excess given to the
       others within the loss time, the quiet time and two epochs, and the
       return to contact after the heal
   * - ``share_random``
     - Random loss up to 10%, bit errors, cuts, transmit holds, member and
       coordinator resets, disables and enables, ``P`` lowered and raised,
       and demand steps, on fixed seeds
   * - ``droop_bound`` with ``--opt share_strap=1``
     - The five-edge bound with sharing enabled, at socket 0 of one socket and
       at a member of eight
   * - ``cap_random`` and ``regs_reset_values`` with valid straps
     - Release 1.2 behaviour with the strap low, at a member socket of the
       ``sockets2`` build and at socket 0 of the small build

Every other test of the list runs with the straps at 0, which the
specification treats as a strap error with sharing disabled.

``make measure`` runs the longer sharing runs of
``dv/tests/measure/list.txt``. They are ``share_adapt`` at 10% loss and at
eight sockets, ``share_contact`` and ``share_exact`` at eight sockets,
``share_random`` at three and eight sockets and on the ``sockets2`` build,
``share_counts`` and ``share_coord_epochs`` at eight sockets with the
coordinator reference, ``share_report_regs`` at eight sockets and
``share_retry_loopback`` at three.

The figures of the architecture were measured by these runs, each on its own
from ``wk_sim`` of the small build (``make test`` runs the same lines), with
the fabric's latency drawn from 20 to 400 cycles unless the table says
otherwise.

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
     - Measured
     - Test
   * - Safety
     - Grants of every socket within ``P`` at every edge
     - No violation in any run; the highest sum reached ``P`` (23,980 of
       24,000 at eight sockets, 2,264 of 2,265 after a lowering)
     - every sharing test, ``small.share_random.1`` and ``.2``
   * - Exactness
     - Every ``S`` equal to the reference fill from the second epoch after a
       change
     - 8 of 8 shares equal in the second and third epochs after the start,
       and 4 of 4 after each of two demand changes
     - ``small.share_exact.1`` and ``.2``
   * - Adaptation
     - Within three epochs, latency up to a period, no loss
     - 1.82 epochs at most over two steps
     - ``small.share_adapt.1``
   * - Adaptation at 10% loss
     - Reported
     - 1.85 epochs at most over four steps at two sockets
     - ``small.share_adapt.11`` (``make measure``)
   * - Contact loss, member
     - ``S`` at ``F`` at the contact timeout, ``H`` at ``F`` after the next
       pass
     - ``S`` at ``F`` and ``LOST`` 12.1 periods after the cut (16 periods
       after the last grant), ``H`` 1.0 period later
     - ``small.share_contact.1`` and ``.2``
   * - Contact loss, coordinator
     - Excess given to the others within the loss time, the quiet time and
       two epochs (47 periods at the defaults)
     - 36.2 periods after the cut in both directions or toward socket 0,
       36.1 away from it
     - ``small.share_contact.1`` to ``.3``
   * - Unchanged
     - The five-edge bound with sharing on, and release 1.2 behaviour with
       the strap low
     - 3,000 of 3,000 crossings throttled in five edges, at socket 0 alone and
       at a member of eight
     - ``sockets2.droop_bound.3``, ``small.droop_bound.4``

In the scenarios above the coordinator's targets and table are not checked
edge by edge. At socket 0 the member's model takes its grants and the
coordinator's events from the coordinator's ports, so the member is checked
against the grants it is given, not against the grants it should get. The
shares are checked against the reference fill only where the scenarios read
them.

The directed scenarios below run the coordinator reference beside socket 0
(see the harness guide, "Coordinator reference"). It checks every grant that
the coordinator issues (the operation of the rules that makes it, its value,
``F``, ``T`` and sequence number), every grant frame sent against its slot,
every loss, reclaim and floor mismatch, and the table sum against the held
``P``. The scenarios also compare ``SOCK_C``, ``SOCK_TARGET``, ``SHARE_SUM``
and ``SHARE_HELD_P`` with the reference where they read them. They use the
small build, an epoch of 4 periods (8 where a retry must come first) and a
timeout of 6 periods (12 with the longer epoch), and are listed in
``dv/tests/test_list.d/share_corner.txt``.

.. list-table::
   :header-rows: 1

   * - Scenario
     - What it exercises
   * - ``share_coord_epochs``
     - Demand changes over several epochs, with the coordinator's registers
       and every ``S`` against the references after each epoch
   * - ``share_counts``
     - One socket with the reference; 2 runs in most of the others, and
       ``NUM_SOCKETS`` (8) runs in ``make measure`` with ``share_counts`` and
       ``share_coord_epochs`` (design review S-5)
   * - ``share_lost_grant``
     - A decrease lost on the way down, its retry under the next number, and
       the member at its target
   * - ``share_lost_answer``
     - An answer lost on the way up, the retry, and the retry's answer that
       clears the unanswered count
   * - ``share_retry_reset``, ``share_s2_retry_reset``
     - A member reset while a retry is in flight, the second with the
       member's reports taking most of a period up and the retry a slow path
       down. The answer to the first grant is lost on the cut in both, so no
       stale answer crosses the retry. ``share_audit_s2_crossing`` runs that
       crossing (S-2)
   * - ``share_cuts``
     - Cuts toward socket 0 only, away from it only and both, each until the
       socket is reclaimed, the others holding the reference targets without
       it, then healed and back in contact (S-8)
   * - ``share_member_reset``
     - A member reset at a random point of the period and a disable with the
       platform's consent, each followed by the return to contact (S-1)
   * - ``share_coord_reset``
     - A coordinator reset in mid-traffic (``--opt part=reset``) and a disable
       and enable (``part=disable``), each followed by the start quiet time
       and the return of every socket (S-1)
   * - ``share_platform_steps``
     - ``P`` lowered below the sum of ``C``: ``SHARE_HELD_P`` keeps the earlier
       ``P`` until the decreases are answered, then ``P`` raised again
   * - ``share_seq_wrap``
     - Twenty epochs of keep-alives and changes, at least one wrap of a
       socket's number, and ``SOCK_STATE`` against the reference
   * - ``share_quiet_report``
     - Grants cut until the socket is quiet: its reports are still taken and
       no grant is sent to it until the reclaim
   * - ``share_drops``
     - A bad CRC, a stray beat, a short frame, an unknown type, a frame of the
       wrong type, another destination and a bad source, injected at socket 0
       and at a member, each counted once in its counter
   * - ``share_backpressure``
     - Transmit ready held low for longer than an epoch at socket 0, then at a
       member
   * - ``share_reset_first_cycle``
     - A read of ``SHARE_S`` and a frame's first beat in the first cycle after
       a reset, at a member and at socket 0
   * - ``share_s3_start_quiet``
     - A member holding a grant with ``T`` = 40 behind a cut while the
       coordinator is disabled, its timeout lowered to 4 and enabled again:
       the member falls before the start quiet time ends (S-3)
   * - ``share_s4_fall_after_pass``
     - A fixed down latency that puts the member's last grant, and so its
       fall, just after a pass start, then a cut: the reclaim follows the
       pass that applies the fall (S-4). The phase reached is logged but
       not checked
   * - ``share_held_increase``
     - Demands swapped between two sockets so that one raise is held: the
       held increase is issued on the answer that frees budget, within the
       epoch (the fix of S-6; the figure is ``share_adapt``)
   * - ``share_floors``
     - A member whose floor is 1,200 against the coordinator's 1,000: the
       floor interrupt, ``SHARE_COORD`` and ``SOCK_STATE`` bits once, and the
       reclaim at the reported floor (S-7)
   * - ``share_cx_out_answer``
     - The protocol model's ``fault-out-answer-hold``: an answer held in the
       member's transmitter while its socket is reclaimed, ``P`` lowered, then
       the answer released; ``C`` stays at the reclaimed value
   * - ``share_cx_restart_report``
     - ``fault-fall-keeps-ack`` and ``fault-first-report-returns``: an answer
       held across the member's fall and a coordinator restart whose first
       probes are lost; the held report, the first after the reclaim, does
       not return the socket to contact. The test does not arrange for the
       held report to name the new probe's number, which
       ``share_audit_first_report`` does
   * - ``share_cx_probe_number``
     - ``fault-probe-new-number``: an ``OUT`` socket probed over several
       epochs with probes and reports lost; every probe carries the spell's
       number, and the socket returns only on a report that names it
   * - ``share_retry_loopback``
     - ``SHARE_RETRY`` at 1 and a held increase to socket 0 issued in the
       first cycles of its allocation pass, so that the loopback answer comes
       after the retry time; the retry under a new number, the unanswered
       count and the shares against the reference, at two sockets, and at
       three in ``make measure`` (``share_retry.txt``)
   * - ``share_reset_one_edge``
     - A reset of one edge after the settings were written away from their
       reset values, and as the first reset from the random initial state;
       ``SHARE_SUM``, every ``SOCK_C``, ``SHARE_HELD_P`` and ``S`` against the
       specification from cycle 0 on (``share_reset.txt``)
   * - ``share_enable_first_pass``
     - An allocation pass that starts in the first cycle after the edge that
       sets ``ENABLE`` takes the budget capped by ``S``
   * - ``share_held_at_register``
     - A held increase due at the edge at which the coordinator registers an
       epoch's targets; the held bit is clear after that edge
   * - ``share_enable_epoch_step``
     - A period strobe in the first enabled cycle counts for the member and
       the coordinator, so ``SHARE_EPOCHS`` follows the specification
   * - ``share_report_regs``
     - ``SOCK_REPORT_H``, ``SOCK_REPORT_D``, ``SOCK_REPORT_F`` and the report
       fields of ``SOCK_STATE`` of every socket against the last report that
       the coordinator reference took, over demand changes and with one
       socket's floor unequal, at three sockets, and at eight in ``make
       measure`` (``share_regs.txt``)
   * - ``share_audit_s2_crossing``
     - Design review S-2 as the review gives it: an answer crosses its
       retry, and the member restarts while the retry waits in socket 0's
       transmitter (``share_audit.txt``)
   * - ``share_audit_first_report``
     - ``fault-first-report-returns``: the first report after a reclaim
       names the new probe number and does not return its socket
   * - ``share_audit_s4_last_grant``
     - Design review S-4 with no later grant: ``C`` at socket 0 against the
       member's ``H`` until the reclaim
   * - ``share_audit_quiet_report``
     - Each report in a quiet time in ``SOCK_STATE`` and ``SOCK_REPORT_H``
   * - ``share_random`` (seed 3)
     - 8% loss and bit errors on every path from the start
   * - ``share_regs_errors``
     - Every write of the sharing region that the specification refuses
       (locked settings while enabled, time fields of 0, ``P`` below the
       socket count times ``F``, ``ENABLE`` with a strap error, any write of
       ``SHARE_STRAPS``) and its allowed neighbour, with ``PSLVERR`` and the
       value read back checked against the register rules and the model, at
       socket 0 of 1 and 8 and socket 3 of 8 (``share_regs_errors.txt``)
   * - ``share_gap_mid_frame``
     - A member reset, a socket 0 reset and a disable at each end after a
       few beats of a frame: the short-frame and destination counters, the
       frame held over a disable, the fall to ``F`` and the return
       (``share_gap.txt``, seeds 1 to 4)
   * - ``share_gap_low_floor``
     - A member floor of 800 under the coordinator's 1,000: the mismatch
       interrupt, ``S`` and ``H`` at 800 after a cut, and the reclaim at
       1,000 (design review S-7)
   * - ``share_gap_probe_spell``
     - Nine probes lost in a row: the spell keeps its first number, and the
       held report leaves the socket out (design review S-11)
   * - ``share_review2_eight_unanswered``
     - A socket leaves contact at its eighth unanswered grant, before the
       loss time, with its answers lost (seed 1) or its grants cut (seed 2)
       (design review S-8, ``share_review2.txt``)
   * - ``share_review2_out_answer``
     - The report taken after a held answer's release is that answer, read
       in ``SOCK_REPORT_*``, and the socket stays out (design review S-9)
   * - ``share_review2_restart_report``
     - A held report from before the member's fall names the restarted
       coordinator's probe number and leaves the socket out, then a report
       arrives with a raise in flight (design review S-10)
   * - ``share_droop``
     - The five-cycle bound at two and three sockets while grants, reports
       and probes move, with crossings aimed at frame beats, at the edges
       that take a frame or apply a grant, and at the pass after a new share;
       seed 2 adds loss, bit errors, gaps and back-pressure
       (``share_droop.txt``)
   * - ``share_tx``
     - Transmit ready held low in the middle of frames at socket 0 and at a
       member, for one cycle and for long spells, with every frame taken
       whole; two report requests merged into one waiting report; and a
       grant issued after a weight change replacing the grant that waits in
       the member's slot while socket 0's transmitter is held, so that only
       the newer grant is sent, with its number (``share_tx.txt``). With two
       sockets the rule that a replaced grant keeps its place in the queue
       cannot be seen
   * - ``share_coord_edges_loss``
     - With an epoch of 4 periods, a timeout of 6, a retry time of 2 and a loss
       time of 5, a member's reports (seed 1) or its grants (seed 2) cut after
       every grant is answered: the retry of the oldest unanswered grant
       ``SHARE_RETRY * 4,000`` cycles after its sent edge, the leave
       ``SHARE_LOSS * 4,000`` cycles after it and the reclaim
       ``(T + 3) * 4,000`` cycles after the last grant sent, each read in
       ``SOCK_STATE`` in the cycle that the edge ends and, in a second spell,
       in the cycle after, with ``SOCKET_LEFT`` and ``SOCKET_RECLAIMED`` logged
       with the next edge's ``TIME``. Seed 1 then sends an answer whose last
       beat makes socket 0 take it at the loss edge, which keeps the socket in
       contact (``share_edges.txt``). The specification does not give the edge
       at which an issued grant enters its slot, so the frame checks of these
       tests take the distance from an issue edge to its frame's first beat as
       three cycles, which this test reads at the retry
   * - ``share_coord_edges_eighth``
     - With an epoch of 16 periods, a timeout of 18, a retry time of 2 and a
       loss time of 40, six retries, each frame starting at its exact cycle,
       and the leave at the seventh's retry edge, where the eighth unanswered
       grant is counted and never sent, read in ``SOCK_STATE`` on both sides of
       the edge, then the reclaim from the seventh grant's sent edge
   * - ``share_coord_edges_start``
     - The end of the start quiet time ``(63 + 3) * 4,000`` cycles after the
       last reset edge (seed 1) and after the edge of an ``ENABLE`` write (seed
       2), at four sockets: one reclaim a cycle in socket order in the log's
       ``TIME``, socket 0's ``SOCK_STATE`` and ``SHARE_COORD`` read before the
       edges (seed 1) and after them (seed 2), and no grant until the first
       probes of the next epoch, of ``F`` and number 1
   * - ``share_coord_edges_held``
     - At three sockets with the reset settings, a held increase issued at the
       edge that ends the first cycle in which ``P`` exceeds the sum of ``C``,
       after the answer of a lowered socket and after a write that raises
       ``P``, with its value from the room under ``P``. ``SHARE_HELD_P`` is
       read in the cycle that the answer's edge ends (seed 1) and in the cycle
       after (seed 2), when it must read the lowered ``P``. After every write
       of ``P``, ``SHARE_HELD_P``, ``SHARE_SUM`` and ``SHARE_PLATFORM`` are
       read from the second cycle after the write's edge and checked against
       the rule of the specification's "Changes of P" paragraph, applied at
       each edge to the coordinator reference's sum. Seed 1 also lowers ``P``
       at the edge that takes an answer which brings the sum within the earlier
       ``P`` but not the new one, so ``SHARE_HELD_P`` must keep the value it
       held before, and then raises and lowers ``P`` with the sum within it,
       the last time to the sum exactly. A read cannot reach the cycle after a
       write's edge, because the bus needs a setup cycle between the two, so a
       held ``P`` that takes a written ``P`` one edge late is not seen. Seed 2
       fails, because the block still reads the earlier ``P`` after the
       answer's edge, and is a known issue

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

``dv/tb/phase`` drives ``wk_phase`` at one site (``tb_phase``) and at two
sites (``tb_phase_2``) with a known sinusoid on the spectrum input. The loop
settings are the reset values of the phase package, and the flagged bin with
the higher average carries a seed word a fraction of a bin off the tone. A
code is presented three cycles before it reaches the spectrum input, and a
request in cycle ``v`` stretches cycle ``v + 1 + L``, so the testbench
expects each window to be centred on the cycle of a supply minimum, worked
out from the sinusoid alone. ``--ratio`` and ``--block`` set ``R`` and ``N``
(4 and 256 by default). The phase reference model runs beside ``wk_phase``
on the same settings and inputs, and each site's state, bin, ``F`` and
``Iv``, the predicted requests and the lost pulse must match it in every
cycle. The tests are in ``dv/tests/test_list.d/phase_unit.txt`` (P-1).

.. list-table::
   :header-rows: 1

   * - Case
     - What it checks
   * - ``tone``
     - Lock within 16,384 cycles of the flag and never lost, Iv positive in
       every locked cycle and within 10% of 255.5 A once settled, and every
       run of the predicted request after lock W/256 of a period long within
       one cycle, with its centre within max(1 cycle, 1/16 period) of the
       minimum in 95% of periods. It runs at 6.25, 12.5, 25 and 37.5 MHz,
       with leads from 0 to 20, widths of 0 to 128, seeds up to 0.4 of a bin
       off and noise 20 dB below the tone. At two sites each site has a
       domain of its own, and a shared domain must carry the OR of both.
       In every case a lock gained with ``F`` outside the lock band of the
       specification is a false lock, and so is a lock whose windows miss
       the minimum in more than 5% of periods. ``F`` must stay within the
       range of its seed, ``F0 -+ (RANGE * RECIP(R)) >> log2 N``
   * - ``tone`` below the alignment tones (``--no-figures``)
     - Tones at R = 8, 16, 32 and 64 (3.125 MHz to 195 kHz), seeded half a
       bin spacing off: lock must be gained and held on the tone, with no
       false lock. The centre, run length and ``Iv`` are reported with no
       figure
   * - ``tone`` at N = 64 and 4,096
     - The range at its reset value reaches a tone half a bin spacing off
       at R = 4 and 64
   * - ``beyond``
     - A tone 1.5 spacings (N = 64, R = 4) and 3.5 spacings (N = 4,096,
       R = 64) off the seed, beyond the range and the lock band's reach
       from the clamp edge. ``F`` must be held at the edge and no lock may
       follow
   * - ``tone_off``
     - The tone stops 16 cycles before the earliest start while the bins
       stay flagged, at 37.5 MHz, 6.25 MHz at two sites and 390.6 kHz at
       R = 64. The tracker must seed and run, and no lock may follow
   * - ``events``
     - Lock kept through a flag drop, lost when the tone stops, a stop on
       a flag loss while unlocked, on a sensor fault and on a disable, each
       reported as a lock loss with no request two edges later, and a new
       lock after each
   * - ``seeds``
     - ``F`` in the first cycle of ``TRACK`` equal to
       ``(word * RECIP(R)) >> 16`` at every ratio from 4 to 64, for a
       random, the largest and a small word

In the listed tone and events cases the mean window centre lay within 0.4
cycles of the minimum from 12.5 to 37.5 MHz, and 0.57 to 0.86 cycles ahead of
it at 6.25 MHz (``make test``, the ``tb_phase`` tests). A sweep of 240 seeds of the noisy 6.25 MHz tone with a lock
count of 256 found one seed that gained lock while Iv was 0.68 of its settled
value and lost it 772 cycles later. A sweep of 300 seeds at the present
default of 1,024 showed no such loss.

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
   * - ``tb_spectrum.14``
     - Tones off the bin grid with a second line from 20 dB below to 20 dB
       above them, window off at ``N`` = 64 to 256 and on at 64 (a known
       issue)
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
     - Sweeps with dwell 1 and 3 over a tone and a comb of weaker tones on the
       grid around it, so that every swept word is at least 20 dB above the
       floor. The result of every counted block (``B(2)`` to
       ``B(K * D + 1)``) is checked for its word, its cycle and its power
       against the spectrum reference over that block's input codes
   * - ``sweep_locked``
     - ``SWEEP_CTRL``, ``SWEEP_START``, ``SWEEP_STEP`` and ``SWEEP_COUNT``
       written right after the start, at every boundary of the sweep (with
       dwell 1 where a longer dwell's step begins) and around the end, in
       sweeps of dwell 1, 2 and 5 and count 1 to 4 (and 0, which reads as 1).
       Every write is refused and reads back unchanged, the sweep runs ``D``
       blocks per word and ``K`` words, and the done entry carries the peak
       and the time of cycle ``w + 1``
   * - ``damp_peak``, ``damp_droop``, ``damp_conflict``, ``damp_reset``
     - Buckets at their peak rate with every credit checked against its
       depth, a droop during damping, a flagged site and a drooping site on
       overlapping domains, and reset with pulses running
   * - ``log_sources``, ``log_slots``
     - Simultaneous events from many sources, a full log, every snapshot slot
       taken with the log unread, popped slots kept until release, and a read
       that waits on copy writes
   * - ``log_order``
     - Every event type: sensor faults, droop escalation of every domain
       from one site, DVFS faults of every domain after a fault clear, the
       trip pin (a thermal and a limit event), stray responses, set and clear
       events and one-block sweeps. Events reach a lower source while higher
       ones wait, a lower and a higher source meet at one edge with the
       pointer between them, and random staggered bursts follow, every third
       on a round that moves the tone, with log reads. The log is read in the
       reference's round-robin order, and all nine types must reach it. Meant
       for the cover points ``fault_cg_error``, ``fault_cleared``,
       ``thermal_trip``, ``sweep_finished``, ``limit_reached`` and the
       escalation and release points of the droop domain
   * - ``log_snapshot_bound``
     - Set events of every site in one round of 64-sample blocks, with every
       other source entering at the same edge or just after: DVFS faults,
       the stray, the trip pin, escalations and sensor faults. A one-block
       sweep ends in that round, so its done entry leaves the arbiter pointer
       at the first DVFS source, and the set events wait behind the sources
       of release 1.0 that can hold an event then. The LDO, phase and sharing
       sources are not driven, so the measured copy ends short of the bound. Back-to-back log reads and
       snapshot reads run during the copies. Every snapshot holds its
       round's averages and the last copy word lands within the
       specification's bound. The scenario prints the highest copy end
       against the bound. The clear-event sources cannot hold an event in a
       round in which the same sites set, so the first term of the bound is
       approached and not reached
   * - ``resdet_restart``
     - A flagged bin disabled by one apply and enabled by the next with a
       missing sample in the block between, then moved to another word and
       back with its site in fault from the end of that block through its
       round, then moved with a valid block between. In each case the flag
       reads clear after the first round of the new settings, the average
       equals the block's power word after its restart, and the flag sets
       again ``SET_COUNT`` rounds later. A commit that changes nothing keeps
       the flag. ``RES_BIN_FLAGS`` of every site is read back to back
       throughout, with tones on two bins, and every read is compared with
       the model. Meant for the changed-bin lines of the detection lane
       (marked results taken, not taken and in fault)
   * - ``log_drop_ceiling``
     - Every site entering fault at every other edge and a stray response at
       every edge with the log full, until ``LOG_DROP`` reaches 65,535. It
       is read at and past the ceiling, written in a cycle that counts, and
       cleared with the sources quiet. Meant for the saturation branch of
       the drop counter
   * - ``snap_release_wrap``
     - Set episodes on every site, each read out and released in order while
       the slots of the last episode stay reserved, until the release
       pointer wraps past the last slot. Every entry names the next slot,
       every snapshot word is read, and refused releases of the next slot
       and of slot ``SLOTS`` are written at the wrap. Meant for the wrap of
       the release and allocation pointers
   * - ``log_escalate_repeat``
     - Site 0 masked onto every domain drives them to level 2 and they
       escalate to 3. The droop is lifted until the throttle shows level 2,
       then restored, so that every domain escalates three times without a
       clear of ``DROOP_ESC_STATUS``. ``IRQ_STATUS.DROOP_ESCALATE`` is cleared
       after the first escalation and must read 1 after the second. The log
       must hold three ``DROOP_ESCALATE`` entries per domain with data 0,
       every domain at one time per escalation, spaced as the throttle showed
       the escalations
   * - ``log_hold_drop``
     - Six bursts of 40 cycles with a new set of hot domains every cycle
       (none in every fourth, so that the trip and the binding input change
       too), a stray response every cycle and, every other cycle, a missing
       sample at every site. Thermal and limit events that find their
       holding register full are dropped. Every thermal entry read must carry
       the hot domains driven in the cycle before its ``TIME``, and every
       limit entry the binding input of the trip two cycles before, so an
       overwritten ``DATA`` shows. The log is then filled
       to 128 entries and a set and clear episode runs, once with free slots
       and once with every slot reserved. Its entries must be counted in
       ``LOG_DROP`` and nowhere else: ``LOG_NO_SNAPSHOT``, ``SNAP_STATUS``,
       ``SNAP_RELEASE`` and ``LOG_COUNT`` unchanged, no copy word in the
       reference, and neither ``IRQ_STATUS.LOG`` nor ``NO_SNAPSHOT`` set
   * - ``log_reset_copy``
     - A full log with a stray and a trip pin change every cycle, reset for
       one and then three cycles at an edge that follows drops, with the
       stray's event held. ``LOG_DROP`` is read in cycle 0 and after it, and
       it, ``LOG_COUNT`` and the log interrupt bits must read 0. Then the
       first slots are filled with complete copies, and after a reset at
       another noise level a new round is cut by a reset at the edge that
       would write word ``k`` of slot 0, for every ``k``, and at the middle
       word of slot 1. The cut word is read in cycle 0 with one wait state,
       and every word of the slots is read after it: words before the cut
       must hold the new copy, taken from the detection reference's averages
       in the cycle before each write, and the rest their old contents. Each
       cut word must differ between the old and the new copy
   * - ``damp_site_mask``
     - ``SITE_MASK`` of a flagged site rewritten at edges spread over running
       damping pulses, with every throttle and ``DAMP_TIGHT`` read compared
       with the damping model, then each mask held and the pulses counted
       per domain
   * - ``fold_detect``
     - A 62.5 MHz tone at R = 4 over a sensor noise floor with detection and
       damping on: no flag, no tight domain and no pulse. The same tone at
       37.5 MHz flags and damps, and the folded tone reads at least 40 dB
       under it. A 100-code folding tone on a sensor with no noise raises no
       flag either, because of the detection floor
   * - ``resdet_floor``
     - ``RES_FLOOR`` raised above a flagged bin clears it and holds it clear,
       a weak tone under the reset floor clears and flags again with the floor
       at its bottom, and with ``CLEAR_THRESH`` at its reset value a flag
       clears through the floor once its tone stops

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
   * - ``cap_windup_hold``
     - The short limiter binds, then its limit is raised so that the
       ceiling binds, then lowered under its average so that it takes over
       again from the ceiling, then released under a binding current
       limiter, and last a thermal trip comes and goes. Every limiter that
       does not bind must hold its integrator at the budget, and the
       limiters must step from the emergency level after the trip
   * - ``cap_windup_saturate``
     - Errors beyond their range in both directions (outputs of exactly the
       budget less 256 and plus 255 at a gain of 1/256), a binding limiter
       whose output and integrator clamp at 0, an output clamped at its
       maximum, and a ceiling lowered under a binding limiter whose
       integrator clamps at the new ceiling
   * - ``cap_enable``
     - Limiters enabled at boot under no load with every limit under a
       quarter of the ceiling, so that the budget must stay at the ceiling,
       then an enable applied with a lower ceiling, and an enable while the
       short limiter binds. After each apply a read in the cycle before the
       restart must return the old output, the output and integrator must
       then read the ceiling, the budget and binding input must be those
       without the new limiter, no limit event may follow, and the pass that
       starts in that cycle must use that budget. The limiter enabled under
       a binding one must step from the ceiling to an output between the
       budget and the ceiling, and its integrator must take the budget
   * - ``cap_status_pair``
     - ``CAP_STATUS`` read at a member socket with the first access cycle
       at each cycle from three before to three after an edge that changes
       the binding input: the edges that set and clear a thermal trip, the
       edges at which a grant moves ``S`` above and below the local budget,
       and the edge at which a contact timeout lowers ``S`` below it. Both
       fields must equal the budget and binding input that the capping model
       gives for the cycle the read samples. It runs at the default and
       ``small`` builds
   * - ``cap_step_mixed``
     - A load step with a load, weight, minimum and requested level per
       domain. Every allocation pass is compared with the reference
       allocation of its own inputs, and the settling of the short-window
       average is printed (judged only in the ``make measure`` run)
   * - ``cap-step`` (``make measure``)
     - The short-window average after a load step, at several limits, steps
       and windows down to 1 ms

The two anti-windup scenarios and ``cap_enable`` read every limiter step after
its integrators are rewritten: the three outputs, the three integrators, the
budget and the binding input. Each value is compared with the capping model
and with the step worked out again in the scenario from the rules of the
specification, with the integrators kept exactly from reset and restarted from
the ceiling when an apply enables their limiter. ``CAP_INTEGRAL`` shows only
the whole budget units of an integrator, so its 24 fraction bits are compared
only through the outputs of the following steps.

In ``cap_current`` the current average passes its 10 A limit in about ten
periods and the current limiter sets the budget from then on, but the average
is still rising, far above the limit, when the run ends after 40 periods. The
limiter starts from the ceiling, and the budget comes down more slowly than
the 1 ms average climbs, so the test checks which input binds and does not
judge settling.

Phase-aligned stretch
---------------------

The phase scenarios pump a Q 6 resonance with the vector loop at its own
frequency, damping off, and set the sensor noise from a tone-to-noise ratio
of 20 dB. The alignment meter reads the supply minima in the PDN model and
the stretch in force in the clock generators (see the harness guide). The
tests are in ``dv/tests/test_list.d/phase_figures.txt``.

.. list-table::
   :header-rows: 1

   * - Test
     - What it exercises
   * - ``stretch.1`` to ``.8``
     - Resonances at 6.25, 12.5, 25 and 37.5 MHz at R = 4 and N = 256 and
       1,024, with bin 0 placed half a bin spacing above the tone. Every
       site must lock within 16,384 cycles of its flag. Over 2,000 periods
       after lock (800 at 6.25 MHz) the stretch in force must cover the
       minimum of every domain with a mask site in at least 95% of periods,
       with the window centre within ``max(1, P / 16)`` cycles of it in at
       least 95%. The reactive stretch alone is measured over as many
       periods with the trackers disabled and comparator 2 tripping half the
       tone amplitude below the mean, and is reported beside it
   * - ``stretch.9``
     - As ``stretch.1`` with a clock-generator latency and ``STRETCH_LEAD``
       of 3
   * - ``stretch.11`` to ``.14``
     - The same figures at the sites1, sites16, bins2 and bins16 builds
   * - ``stretch_duty.1`` to ``.4``
     - Trackers enabled on even sites below 8 only, with no droop level. At
       widths 64, 128, 16 and 200 each run of ``o_clk_stretch`` of a
       reached domain lasts ``W / 256`` of the period within one cycle, once
       per period, and no other domain is ever stretched. Runs at 12.5 MHz on
       the default, sites1 and sites16 builds and at 15 MHz, whose period is
       not a whole number of cycles, on the default build
   * - ``stretch.31`` to ``.35``
     - Lock times of lower tones, 3.125 MHz at R = 8 down to 195 kHz at
       R = 64, reported with no figure, and no false lock
   * - ``stretch.36`` to ``.38``, ``stretch.39`` (``make measure``)
     - The range at its reset value with bin 0 half a bin spacing above the
       tone: 25 MHz at N = 64 and 4,096 with the figures of ``stretch.1``,
       and 390.6 kHz at R = 64 and N = 64 and 4,096, reported with no
       figure and no false lock. The run at N = 4,096 and R = 64 takes
       blocks of 262,144 cycles and is left to ``make measure``

Every ``stretch`` run judges each lock for false lock, in the report-only
runs too. A lock is false when ``F`` at the first poll that reads it locked
lies outside the lock band of the specification's "Loop" section, taken from
the seed's base and the reset values of ``KPO`` and ``LOCKN``, or when the
stretch in force after lock covers fewer than 95% of the supply minima of a
domain with a mask site.

Phase loop behaviour
--------------------

These scenarios hold locked trackers through the disturbances of the review
findings and check how lock is lost and taken again. All but two drive the
sensor codes with tones of 40 codes and 2 codes rms of noise at R = 4 and
N = 256, and judge each run of ``o_clk_stretch`` against the known phase of
its tone. ``phase_dvfs_step`` and ``phase_damp_unlock`` pump a Q 6
resonance with the vector loop instead, and the first judges the stretch in
force with the alignment meter. Lock is polled through ``PHASE_STATE`` of
every enabled site, and the log and ``IRQ_STATUS.PHASE_LOST`` are read after
each step. The tests are in ``dv/tests/test_list.d/phase_loop.txt``, at the
default, sites1, sites16, bins2 and bins16 builds with a different tone at
each.

.. list-table::
   :header-rows: 1

   * - Test
     - What it exercises
   * - ``phase_dvfs_step``
     - A regulator step of 60 VIDs (384 codes), down and then up, on the home
       domain of a locked site under a 6.25 MHz resonance at 20 dB. Lock must
       hold at every poll with no lock entry and no ``PHASE_LOST``, and over
       16,384 cycles after each step the stretch in force must cover the
       minimum, with the centre within ``max(1, P / 16)`` cycles, in 95% of
       periods (P-2)
   * - ``phase_bin_reprogram``, ``phase_bin_between``
     - The tracked bin's word moved twice by a spectrum commit while locked,
       so that its flag clears and sets again, and a tone gliding from a
       quarter of a spacing above bin 0 to exactly between bins 0 and 1,
       held there, and on until the two flags have traded places. Lock must
       hold on the seed bin throughout, with no lock entry and the window on
       the tone (P-3)
   * - ``phase_enable_flagged``, ``phase_fault_clear``
     - Trackers enabled on sites flagged for four blocks, by the site enable,
       by one site's re-enable and by the global enable, and a stuck-at-zero
       fault that clears with the site's flag frozen. No tracker may run
       before ``SETTLE`` cycles, and each must lock within 16,384 cycles plus
       ``SETTLE`` of the write or the clear, with bin 0 half a bin spacing
       from the tone (P-5)
   * - ``phase_stuck_track``
     - A sensor that sticks under a tracking site. ``o_clk_stretch`` of its
       domain must be low from the fourth cycle after the fault edge, and
       ``o_irq`` and the lost entry must come at the edge after it
   * - ``phase_damp_unlock``
     - Damping turned on under locked trackers with ``AMP`` at 0.6 of the
       ``Iv`` of the undamped tone. Every site must lose lock once, and no
       domain may stretch afterwards
   * - ``phase_two_sites``
     - Two sites on tones of 25 and 37.5 MHz mapped to one domain and each
       alone to another. The shared domain must stretch exactly in the cycles
       in which either of the others does
   * - ``phase_jump``
     - The tone jumps from bin 0 to bin 1. Each site must lose lock, lock
       again on bin 1 and centre its window on the new tone
   * - ``phase_tone_off``
     - Flagged sites enabled, and the tone stopped 16 cycles before the
       settle count ends. Every tracker must seed and track while its bin is
       flagged, and none may lock or log a gained entry over 65,536 cycles

The runs at builds other than the default one are listed as known issues
until they have been run against the reference model's phase trackers.

Cover points
------------

Each scenario prints what it reached. The points that the suite must reach
are every site level and domain level, escalation to level 3 from level 1 and
from level 2, a release from every level, each fault cause, each decision rule
of the sequencers, a retarget while each kind of command is in flight, a
sequencer waiting on the held VID, a scaled pass, a pass with every core
boosting, each ``PSLVERR`` case, every cause of an LDO bypass and a return to
regulation after each, a lane regulating at a setpoint clipped at 0, an
LDO fault edge that leaves two or more cores pending, a phase tracker
stopping for each cause, lock lost and regained, a locked tracker running
on through a flag drop, a request with and without a lead that wraps the
phase, and requests of two sites on one domain in the same cycle. With
budget sharing they also include each member contact state and each
coordinator socket state entered, a reclaim, a probe, a retry and a held
increase issued, a frame dropped by each receive rule, transmit
back-pressure in mid-frame, a grant that replaces one waiting in its slot,
and each of the two searches of the socket fill.
``make coverage`` counts each of them as a cover property (see `Coverage`_).

Coverage
--------

``make coverage`` measures what the test list reaches in the RTL. Every model
that ``make test`` builds carries Verilator's line, branch and cover-point
counts, and each test writes its own data file,
``coverage/data/<test>/coverage.dat`` in the build folder. ``make coverage``
merges the files of the last ``make test`` with ``verilator_coverage`` and
writes ``coverage/report.txt``. It builds and runs nothing itself, so the
usual sequence is:

.. code-block:: sh

   make test JOBS=4
   make coverage

The requirement is 90% of the line points and 90% of the branch points, and
every cover point hit at least once. The target fails when a figure is below
90%, a cover point is never hit, a test of the list failed without being a
known issue, a test that passed left no data file, an exclusion no longer
matches the source, or a line of the merged data cannot be parsed. A test
whose data is missing or older than its binary, or that was run with other
options than the list now gives, runs again first. With
``COVERAGE_RERUN=0``, as CI calls it, such a test fails the target instead.
A test that fails as a known issue is run, but its data is left out.
The LDO unit (``wk_ldo`` and its lanes) and the phase unit (``wk_phase``,
its lanes and its tables) must also reach 90% of their line and branch
points on their own, and so must the sharing unit (``wk_share``, its
receiver, transmitter, member, coordinator and fill, and its package).

``COVERAGE_TESTS`` limits the report to the tests whose names match its
patterns, for example
``make coverage COVERAGE_TESTS='small.share* small.sockets.*'``, which
gives one feature's figures without running the rest of the list. Such a
report misses what the other tests reach, so its total figures and its cover
points of other units do not measure the requirement.

The unit testbenches of the allocator, the sequencers, the CORDIC, the
magnitude engine, the spectrum chain and the phase trackers are built by
Verilator, because the
simulator's models write a data file without points. The figures therefore
cover the nine top-level builds (``default``, ``cores4``, ``cores64``,
``sites1``, ``sites16``, ``bins2``, ``bins16``, ``small`` and ``sockets2``)
and every unit testbench. The sharing scenarios run several sockets in one
model, and each socket's counts are merged into the test's data file. A point counts as hit when any test of any build reaches it.
``COVERAGE=0`` builds plain models, for example to time a test without the
counts.

Speed of the counted models
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The counts slow the models down. The table gives the user time of five tests
of the default build, each run with a plain model and with a counted one built
at two optimization levels of the per-cycle code, one after another on the
shared machine. The counted models are built at ``-O1`` (``SIM_OPT_FAST``), the
level of the plain ones, because ``-O2`` ran no faster and took longer to
compile.

.. list-table::
   :header-rows: 1

   * - Test (default build)
     - Plain model
     - Counted, ``-O1``
     - Counted, ``-O2``
   * - ``droop_hysteresis.1``
     - 0.75 s
     - 1.17 s (1.56x)
     - 1.54 s (2.05x)
   * - ``resonance.11``
     - 5.75 s
     - 10.92 s (1.90x)
     - 13.39 s (2.33x)
   * - ``cap_random.1``
     - 4.76 s
     - 6.90 s (1.45x)
     - 10.49 s (2.20x)
   * - ``dvfs_ramp.1``
     - 15.42 s
     - 32.56 s (2.11x)
     - 33.76 s (2.19x)
   * - ``alloc_random.1``
     - 17.50 s
     - 30.93 s (1.77x)
     - 42.54 s (2.43x)
   * - Sum
     - 44.18 s
     - 82.48 s (1.87x)
     - 101.72 s (2.30x)

The models were built from the RTL of commit 51606dc. A second run of the
plain and the ``-O1`` models gave 1.80 times in sum. The counted ``-O1``
build of the default model took 4 min 8 s of compiler time,
and the ``-O2`` build 7 min 12 s with the harness files already in the
compiler cache. The spectrum chain of the unit testbench stays at ``-O2``
(``SPECTRUM_OPT``), at which ``tb_spectrum.1`` ran 12% faster than at ``-O1``.

The unit testbenches ran as fast or faster under Verilator, except the
spectrum chain. The table gives the user time of one test each, built by the
simulator as before and by Verilator with the counts, run one after the other.
The spectrum chain took about as long in a plain Verilator build (31.36 s), so
its cost is that of the simulator change, not of the counts.

.. list-table::
   :header-rows: 1

   * - Test
     - Simulator
     - Verilator, counted
   * - ``tb_alloc_32.1``
     - 5.00 s
     - 1.80 s
   * - ``tb_dvfs.1``
     - 4.86 s
     - 4.84 s
   * - ``tb_spectrum.1``
     - 13.50 s
     - 33.31 s

What is counted
~~~~~~~~~~~~~~~

Verilator 5.052 gives two kinds of points. A line point is one block of
statements, such as the body of a process, one ``case`` item or one ``else
if`` arm, and covers every line in it. A branch point is the taken or the
untaken arm of an ``if``, or one arm of a conditional operator. The report
counts each point of a source file once, summed over instances, parameter sets
and builds. Verilator merges the instances of a module, so a point reached at
one site or domain counts as reached at all of them. Code inside a generate
branch that no build elaborates makes no point at all, so it is neither
counted nor reported.

The report gives the line and branch points hit per RTL file, per unit and in
total, the points each exclusion removed with its reason, and every cover
point with its count. ``coverage/uncovered.txt`` in the build folder lists
every point missed with its source line, and ``coverage/annotated`` holds each
source file with the count of every point.

Exclusions
~~~~~~~~~~

``dv/coverage/exclusions.txt`` lists what the figures leave out, each with its
reason. Nothing else is excluded. A rule can take out whole files, the blocks
under a macro, one function, or one source line, optionally only its points of
one kind. A line rule also gives the text of its line, and ``make coverage``
fails when the line no longer reads so, or when a line or function rule takes
out no point, so that an edit of the RTL cannot move a rule onto other code.

.. list-table::
   :header-rows: 1

   * - Excluded
     - Reason
   * - ``wk_hann_table``, ``wk_log2_table``, ``wk_decim_coef``, ``wk_avg_coef``
     - Constant tables generated by the scripts in ``rtl/gen``. Each case arm
       is one entry, so their points count the entries that the tests happen
       to read, not logic.
   * - ``rtl/models``
     - Simulation models of the RAM macros, which are not part of the design.
   * - Blocks under ```ifndef SYNTHESIS`` and ```ifdef WK_ALLOC_CHECKS``
     - Assertion checkers and their helper registers, which synthesis leaves
       out. They run in every test.
   * - The ``default`` arms of the pass state machine (``wk_alloc``) and the
       sweep state machine (``wk_sweep``)
     - Reset puts the state register in a named state, and every assignment
       gives it one, each with its own arm.
   * - The ``default`` arm of the limiter register decode (``wk_regs_cap``)
     - The select is a 2-bit field whose four values each have an arm.
   * - The ``default`` arms of the register writes of ``wk_regs_damp`` and
       ``wk_regs_telem``
     - A write reaches the region only when it is legal, and every legal
       register has an arm.
   * - The held arm of the good-sample count (``wk_sense_site``)
     - The count takes its next value only while that is below the good
       limit, at most ``COUNT_MAX``, so it never reaches ``COUNT_MAX``.
   * - The copy of the last word of an odd bin count (``wk_snapshot``)
     - Every build and testbench has an even ``NUM_BINS``.
   * - The function ``first_core`` (``wk_telem``)
     - It runs only at elaboration, to compute a parameter.

Cover properties
~~~~~~~~~~~~~~~~

The cover points are SystemVerilog cover properties in
``dv/coverage/wk_cover_points.sv``, bound into the units so that the RTL stays
free of them. Verilator counts each property in the data file, and the report
reads the count from there.


.. list-table::
   :header-rows: 1

   * - Unit
     - Points
   * - Sense site
     - Site levels 0, 1 and 2, a missing sample, a stuck sample, fault entry
       and recovery
   * - Droop domain
     - Domain levels 0 to 3, escalation from 1 to 2, escalation to 3 from a
       base of 1 and from a base of 2, a release from levels 1, 2 and 3
   * - DVFS sequencer
     - Every decision rule (ratio and VID resynchronization, raise with the
       ratio first and with the VID first, lower, VID only, at target, held
       by owed answers, waiting on the held VID), a retarget while a
       regulator command and while a clock command is in flight, each of the
       six fault causes, a fault clear, and a stray answer on each port
   * - LDO lane
     - A bypass for each cause (setpoint rise, droop, fault, global and core
       disable, lost headroom, sequencer not ready), a return to regulation
       after each of them, and a lane regulating at a setpoint clipped at 0
   * - LDO unit
     - A fault edge that leaves two or more cores pending
   * - Phase lane
     - A stop on a flag loss while unlocked, on a sensor fault and on a
       disable, a lock loss, a lock gained after a loss, a locked tracker
       running on with its bin unflagged, and a request whose lead wraps
       the phase (``θ + LD`` at or above 2**32) and one whose lead does not
   * - Phase unit
     - Requests of two sites on one domain in the same cycle
   * - Allocator
     - A filled pass, a scaled pass, a pass with every core boosting, and a
       pass that admits a boost
   * - Registers
     - ``PSLVERR`` for an unmapped read, a partial strobe, an unmapped write,
       and a refused write to a mapped register. The last point counts the
       read-only, illegal-encoding, VF-table, spectrum-pending and
       snapshot-release cases together, so it does not show that each of
       them was reached.
   * - Sharing member
     - Each contact state entered (``NONE``, ``CONTACT`` and ``LOST``).
       ``NONE`` counts only when a disable ends contact, not at reset
   * - Sharing coordinator
     - Each socket state entered at any socket (``START``, ``CONTACT``,
       ``QUIET`` and ``OUT``), a reclaim, a probe issued, a retry issued and
       a held increase issued. A retry or held increase at the grant that
       takes its socket out of contact is not counted, because it is not
       sent
   * - Sharing receiver
     - A frame dropped by each rule: CRC, short frame, type, destination and
       source
   * - Sharing transmitter
     - Back-pressure on a beat after the first of a frame, and a grant that
       replaces the one waiting in its slot
   * - Socket fill
     - The first search, with the parts capped at the wants, and the second,
       with the wants met and the rest shared by weight
   * - Top level
     - A droop while a voltage command is offered in the same domain, sites
       at levels 1 and 2 at once, a stuck sample at a flagged site, a
       spectrum commit in mid-block, damping tightened in a throttled domain,
       the thermal trip, a finished sweep and a limit event

Figures
~~~~~~~

These figures were measured on commit c31b838 by ``.ci/run`` from a fresh
clone on 8 cores. ``make test`` built every model with an empty compiler cache
and ran the 285 tests of the list in 639 s, and ``make coverage`` then merged
and reported them. 284 tests passed and ``tb_spectrum.13`` failed as a known
issue, so its data is left out.

.. list-table::
   :header-rows: 1

   * - Unit
     - Line points hit
     - Branch points hit
   * - alloc
     - 47/47 (100.0%)
     - 71/72 (98.6%)
   * - cap
     - 31/31 (100.0%)
     - 54/54 (100.0%)
   * - damp
     - 22/22 (100.0%)
     - 12/12 (100.0%)
   * - decim
     - 38/38 (100.0%)
     - 54/54 (100.0%)
   * - droop
     - 18/18 (100.0%)
     - 16/16 (100.0%)
   * - dvfs
     - 33/33 (100.0%)
     - 37/38 (97.4%)
   * - goertzel
     - 102/102 (100.0%)
     - 144/144 (100.0%)
   * - ldo
     - 15/15 (100.0%)
     - 18/18 (100.0%)
   * - regs
     - 447/447 (100.0%)
     - 350/351 (99.7%)
   * - resdet
     - 43/43 (100.0%)
     - 82/82 (100.0%)
   * - sense
     - 32/32 (100.0%)
     - 34/35 (97.1%)
   * - telem
     - 31/31 (100.0%)
     - 62/62 (100.0%)
   * - top
     - 4/4 (100.0%)
     - 8/8 (100.0%)
   * - Total
     - 863/863 (100.0%)
     - 942/946 (99.6%)

Every unit meets the 90% of the requirement, and all 68 cover points were
hit, so ``make coverage`` passes. These four branch points were missed:

.. list-table::
   :header-rows: 1

   * - Point
     - What it needs
   * - ``wk_alloc`` line 408, taken arm
     - A lane grant at its saturation bit
   * - ``wk_dvfs_seq`` line 242, untaken arm
     - A sequencer timeout counter held at its ceiling
   * - ``wk_regs_log`` line 139, untaken arm
     - An access in the snapshot window past the last slot word
   * - ``wk_sense_site`` line 173, taken arm
     - The stuck-sample count held at its ceiling

Deliberate test bugs
--------------------

``dv/mutants/mutants.tsv`` holds one-line faults drawn with ``shuf`` by
``dv/mutants/draw`` and applied to copies of the tree by ``make mutants``.
The requirement is 30 across the units, half in control logic. Each unit's
share follows its lines of logic, less what the units of the first release
had already drawn. A surviving fault is proved equivalent with
``dv/mutants/prove`` where the equivalence checker can match the design, and
waived with a reason otherwise.

The LDO control of release 1.1 added six rows, m034 to m039, drawn with
``dv/mutants/draw`` on the lines of ``wk_ldo`` and on the lines the feature
changed in ``wk_dvfs_seq`` and ``wk_droop``, three in control logic and three
in datapath. m034 is proved equivalent by ``dv/mutants/prove m034``, and
the others are killed by ``ldo_random`` or, for m037, by ``ldo_held_each``.
In the run of ``.ci/run`` on commit c31b838 the 36 rows gave 32 killed,
3 proved equivalent and 1 waived, in 281 s.

Budget sharing in release 1.3 added m046 to m052. Five were drawn by
``dv/mutants/draw share 5`` on the lines of ``wk_share`` and its units, and
m051 by ``dv/mutants/draw regs 1 --since c019886`` on the lines that the
sharing region added to the register file since release 1.2. m048 changed
an enumeration constant of the coordinator to a duplicate, which does not
build, so it left the table and m052 was drawn in its place by
``dv/mutants/draw share 1``. The six rows are three in control logic and
three in datapath, and each names a directed sharing test of the small
build.

.. list-table::
   :header-rows: 1

   * - Row
     - Fault
     - Test
   * - m046
     - The coordinator takes the fill's targets and clears the held bits in
       every cycle but the one in which the fill ends
     - ``share_coord_epochs``
   * - m047
     - The receiver takes frames addressed to other sockets and drops its
       own
     - ``share_coord_epochs``
   * - m049
     - The sent, retry and loss timers of socket 0 never run
     - ``share_retry_loopback``
   * - m050
     - An answer, a reclaim or a departure from contact starts a loss run
       in place of ending it
     - ``share_coord_epochs``
   * - m051
     - ``SOCK_REPORT_D`` is not decoded, and ``SOCK_REPORT_F`` matches two
       arms of the select
     - ``share_report_regs``
   * - m052
     - The coordinator's sum, held ``P``, start quiet time, mismatch flag and
       epoch count take their reset values in every cycle out of reset and
       run only in reset
     - ``share_coord_epochs``

Socket 0's member is served by the loopback and answers a grant at the
end of its next allocation pass, so m049 changes what the coordinator does
only when socket 0's answer is later than the retry time, which
``share_retry_loopback`` arranges with ``SHARE_RETRY`` at 1. The mutant
also stops socket 0 from leaving contact at its loss time, which no test
runs, because the loopback answers within a period and a pass.
