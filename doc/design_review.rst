Design review
=============

The architecture was reviewed before design work began, by reviewers who had
only the requirements and the plan. Each finding below is a case that failed
on the plan as first written. The plan and the specification were changed for
every one of them, and the last column names the test or run that covers the
case in this repository.

A second set of cases came from a later reading of the plan and the
requirements. They are listed after the first table with the same columns,
and a third table holds the cases found while the design was built and
verified.

Findings on the plan
--------------------

.. list-table::
   :header-rows: 1
   :widths: 6 30 7 30 27

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - After a sequencer fault, or a block reset while the plant stays at the
       top level, the sequencer's idea of voltage and frequency is not the
       plant's, and a voltage command can lower the rail under a fast clock.
     - high
     - Sequencers start disabled. On enable and on fault clear both codes are
       unknown and a frequency command to level 0 comes first. A failed
       frequency command counts as the higher frequency. Stray responses are
       discarded and counted.
     - ``dvfs_reset_midramp``, ``dvfs_errors``, ``dvfs_stray`` (top level),
       the ``dvfs`` unit testbench, and the every-cycle frequency-voltage
       check in the harness.
   * - DR-2
     - Rewriting the VID of the running level leaves the domain at the old
       voltage, and a table-driven droop reference jumps, so every sample
       trips and the domain stalls for good.
     - high
     - Sequencers keep acknowledged codes, not levels. The droop reference is
       a stored nominal VID. The VF table is writable only while the
       sequencers are disabled.
     - ``vf_table_protect``
   * - DR-3
     - The last block before a settings change was converted with the new
       coefficient and block length.
     - high
     - Block-end snapshots carry their own settings and a tag.
     - ``tb_spectrum.1`` to ``.8`` apply new words, block lengths and ratios
       in mid-block, including 4,096 to 64 with every word changed, and check
       the last old and first new block of every bin against the NumPy
       reference. ``spectrum_reprogram`` does the same at the top level (both
       blocks within 0.071 dB).
   * - DR-4
     - Snapshot slots were reused while unread log entries still named them.
     - medium
     - Slots are taken in FIFO order and freed only on release, with a
       no-snapshot flag and a counter when none is free.
     - ``log_slots`` (default, bins16 and bins2) takes every slot with the log
       unread, drops events with the log full, checks the no-snapshot flag and
       counter, and checks every snapshot word against the model.
       ``log_snapshot_bound`` sets every site in one round of 64-sample
       blocks behind other sources with reads during the copies and checks
       the specification's copy bound. Every other run checks only that each
       snapshot holds its round's averages, against the model.
   * - DR-5
     - At ``NUM_CORES = 4`` the empty domains ramped to the top level with no
       budget.
     - high
     - An empty domain is parked at level 0, left out of allocation, and its
       sequencer never issues a command.
     - ``cores4_empty_domains`` on the ``cores4`` build, and the ``alloc`` and
       ``dvfs`` unit testbenches at ``NUM_CORES = 4``.
   * - DR-6
     - With one idle core in a domain, grants priced each core at its own
       level and the domain could not reach its requested level.
     - high
     - A domain's requested level is the highest of its cores, and every core
       of the domain demands that level's power.
     - ``alloc_idle_core`` and the ``alloc`` unit testbench.
   * - DR-7
     - A water fill with one multiplier took about 1,660 cycles at 64 cores.
     - medium
     - Bit-serial search on one pipelined adder tree, about 170 cycles at any
       core count.
     - The ``alloc`` unit testbench logs the pass length: 261 cycles at
       ``NUM_CORES = 64``, 229 at 32 and 147 at 4, inside the period sequence
       but above the estimate of 170.
   * - DR-8
     - Droop stage 2 chained subtract, multiply, round and saturate, about
       2.6 to 3.0 ns.
     - high
     - Stage 2 is one multiply with the offset and rounding folded into a
       constant. Rounding and saturation for the spectrum path happen a cycle
       later.
     - The five-cycle bound is checked on every crossing by the reference
       model in every droop scenario, measured by ``droop_bound`` and
       ``damp_droop``, and proved by the ``droop`` formal job. Stage 2 first
       missed 2.5 ns by 214.9 ps in the synthesis tool's timer. It now keeps
       the calibrated sum in carry-save form and resolves it in the comparator
       stage, and ``make synth`` gives it positive slack in both timers (see
       the README).
   * - DR-9
     - The token-bucket loop chained add, compare, subtract and sign test.
     - high
     - Precomputed differences, one add and two muxes in the loop.
     - ``damp_peak`` drives buckets at their peak rate and checks every credit
       of the model against its depth at every edge, with the throttle equal
       to the model's. An assertion in the bucket checks the design's own
       credit. The loop has +603.0 ps in the synthesis tool's timer and
       +890.1 ps in OpenSTA at the slow corner (``make synth``).
   * - DR-10
     - A fixed compensator left at least 0.25 dB at 0.375 of the output rate.
     - high
     - End-to-end reference on the input codes, FIR coefficients per ratio.
     - ``tb_spectrum.1`` to ``.8`` (every block length and every even ratio,
       tones at 0.375 and 0.40 of the output rate and between two bins) and
       ``tb_spectrum.12`` (full scale) in ``make test``, and the full cross of
       every length and ratio in ``make measure``. Worst bin error 0.206 dB.
       Off-grid tones with the window off at N = 64 and 128 are a known issue.

Later cases
-----------

.. list-table::
   :header-rows: 1
   :widths: 6 30 7 30 27

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R2-1
     - A late answer to a timed-out frequency raise completed the level-0
       command of the resynchronization, and the next voltage command lowered
       the rail under the fast clock.
     - high
     - Responses carry the code in force and are answered in order. Only a
       response with the commanded code completes a command. Any other is
       discarded and counted.
     - ``dvfs_errors`` (top level), and the late-answer, two-late-answer and
       fifteen-owed cases of the ``dvfs`` unit testbench. While this was
       tested, a second form of the case was found: two late answers queued at
       the responder let the first complete a newer command with the same
       code. Each port now counts the answers it is owed, and only the answer
       to the newest command can complete it.
   * - R2-2
     - A loop-group commit replaced the VF table while the sequencers ran.
     - high
     - The VF table has its own commit, accepted only while the sequencers
       are disabled. A sequencer does not start while that commit is pending.
     - ``vf_table_protect`` and ``vf_commit_then_enable``.
   * - R2-3
     - An escalated level was released while the droop persisted, so the
       domain oscillated between levels 2 and 3.
     - medium
     - An escalated level is held while the inputs stay at or above the
       escalation base.
     - ``droop_escalation``.
   * - R2-4
     - The decimator folded a tone above the output band onto a bin and
       flagged a false resonance.
     - high
     - The CIC decimates by R/2 and the FIR runs at twice the output rate,
       rejecting everything above 0.6 of the output rate. Ratios are even.
     - ``tb_spectrum.11`` (folding tones at R = 4 to 64, every bin at least
       40 dB under an equal passband tone, and equal tones at 0.375 and 0.625
       of the output rate), ``spectrum_fold``, and ``fold_detect`` with
       detection and damping on: no flag over a sensor noise floor, and none
       from a 100-code tone on a sensor with no noise, which the detection
       floor holds back (D-2), while the same tone at 37.5 MHz flags.
   * - R2-5
     - Rounding inside the water-fill search let a core exceed its fluid share
       (99 granted against 76.3).
     - high
     - The search keeps fraction bits and only the final grants are rounded
       down.
     - The worked case in the ``alloc`` unit testbench, and ``alloc_random``.
   * - R2-6
     - Popping a log entry freed its snapshot slot before software could read
       it.
     - medium
     - A slot stays reserved until software releases it.
     - ``log_slots`` pops entries without releasing their slots while new
       resonance events arrive, and checks that they take only free slots or
       none.

Cases found during design
-------------------------

.. list-table::
   :header-rows: 1
   :widths: 6 30 7 30 27

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - D-1
     - At R = 4, with the CIC alone ahead of the FIR, a 160 MHz tone folds
       onto 0.40 of the output rate only 39.07 dB under a passband tone,
       because the FIR must lift that edge by 1.74 dB to flatten the passband.
     - high
     - A two-tap filter (1 + z^-1) at 400 MHz ahead of the CIC puts 9.8 dB
       more on that fold. The FIR compensates its droop as well.
     - The coefficient generator checks every ratio from the quantized
       coefficients (worst rejection 44.33 dB at R = 6, worst passband error
       0.0744 dB), and ``tb_spectrum.11`` checks folding tones in simulation.
   * - D-2
     - At R = 4 a 62.5 MHz tone of 100 codes on a sensor with no noise
       flagged its site and started damping. Its folded residual was 50.9 dB
       under the same tone in the passband, but detection compared the bin
       only with the site's wideband power, which the same residual made up.
     - high
     - A bin counts toward a set only above an absolute floor
       (``RES_FLOOR``, reset 30.1 dB) and counts toward a clear at or under
       it.
     - ``fold_detect.3`` (the failing case), and ``resdet_floor`` for the
       floor itself.
   * - D-3
     - A flagged bin is disabled by one apply and enabled again by the next,
       with only invalid blocks between them. It comes back with its old
       average and flag, and its site goes on selecting the tight damping set
       for a tone the bin no longer watched.
     - medium
     - The first round after an apply that changes a bin's word or
       ``ENABLE`` is marked. A marked round clears the bin's flag and
       persistence count, and restarts its average (or stops it when the
       result is not taken).
     - ``resdet_restart`` on the default, 1-site and 16-site builds, and the
       detection unit's assertions on marked rounds.
   * - D-4
     - Reset is asserted while a snapshot copy runs. The copy writes one more
       word at the first reset edge, and because the snapshot memory is not
       cleared that word outlives the reset.
     - low
     - The memory's enable is held off while reset is low. The specification
       states what a slot holds after a reset in mid-copy.
     - ``log_reset_copy``, and ``a_reset_idle`` in the snapshot unit.
   * - D-5
     - Software enables the short limiter at boot with its limit under a
       quarter of the ceiling and no load. Its integrator is still 0 from
       reset, so its first step binds at once with the proportional term
       alone (a budget of 8,124 against a ceiling of 30,000), and the budget
       then climbs back only at the integral rate. The same happens whenever
       a limiter is enabled after a step that ran with the ceiling at its
       reset value of 0.
     - medium
     - A limiter whose ``ENABLE`` is applied going from 0 to 1 at strobe edge
       ``s`` restarts at edge ``s + 1`` with its output at the ceiling and its
       integrator at the ceiling times 2**24, and takes no part in the budget
       until then.
     - ``cap_enable`` on the default and 64-core builds, ``cap_windup_hold``
       and ``cap_windup_saturate``, and the capping unit's restart
       assertions.

Per-core LDO control
--------------------

The LDO control of release 1.1 was reviewed in the same way before its RTL
was written, with the architecture's new section and the requirements.

.. list-table::
   :header-rows: 1
   :widths: 6 30 7 30 27

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - L-1
     - A droop bypassed a regulating core (setpoint 54, rail 60) during a
       60-to-70 voltage command. The answer raised the setpoint to 64 while
       the core was in bypass, the droop ended two edges later, and the lane
       regulated at 64 with held VID 70 while the core had only reached
       about 57, so the frequency rose to a level that needs 70. A fault
       clear, an enable toggle or a short sequencer resync did the same.
     - high
     - Every bypass lasts at least ``LDO_SWITCH`` cycles before regulation
       resumes, whatever its cause, and in those cycles the lane's held VID
       is the lower of its old value and the nominal VID.
     - ``default.ldo_droop_ramp.1``, ``cores4.ldo_droop_ramp.1`` and
       ``cores64.ldo_droop_ramp.1`` start a droop bypass 15, 12, 11, 8, 4,
       2 or 1 edges before the answer of a raise, at it, or one edge after
       it, and place a fault clear, core and global enable toggles and a
       short resync around the answer, with the per-core rule judged at
       every edge. The ``ldo`` task
       of the sequencer proof (``make formal``) proves that a lane regulates
       again only after ``LDO_SWITCH`` cycles of bypass and that its held
       VID does not rise within them. Its induction step fails on the second
       check when the held VID follows the nominal VID in a bypass.
   * - L-2
     - A core regulating at 64 (trim 6, a level that needs 70) goes to
       bypass for a droop or a DVFS rise. For the switch time it sits between
       64 and the rail, and a checker that judges a bypassed core at its raw
       voltage flags it although it is safe, while a checker that leaves the
       bypass case out misses L-1.
     - medium
     - The trim in force is the regulating trim, the trim of the last
       regulating cycle during the first ``LDO_SWITCH`` cycles of a bypass,
       and 0 afterwards. The specification states it once, under the per-core
       voltage invariant.
     - The per-core rule in the harness, computed from the observed ports
       and written trims, and the trim in force of the reference model,
       compared at every edge of every scenario with LDO control on.
       ``default.ldo_selftest.1`` shows that the rule stays quiet for a core
       that rises to the rail in the first ``LDO_SWITCH`` cycles of a bypass
       with its last trim in force, and flags a core still below the rail
       after them and one that regulates below the nominal VID less its
       trim.
   * - L-3
     - With ``VID[0]`` 40, trim 6, headroom 4 and floor 38, the setpoint
       clamps to 38 with 2 codes of real headroom, and the LDO drops out and
       faults at every visit to level 0. With the trim equal to the headroom,
       every first droop drops the LDO out before the bypass of edge 5 and
       latches a fault. A lane whose clamped setpoint did not move on a rise
       never updated its held value, so the sequencer waited forever.
     - medium
     - A lane regulates only while ``N - S >= LDO_HEADROOM``, which software
       sets to the dropout plus the depth of a first droop. While a lane
       regulates its held value follows ``N`` at every edge.
     - ``default.ldo_floor.1``, ``cores4.ldo_floor.1`` and
       ``cores64.ldo_floor.1`` run the floor clamping at level 0, the
       headroom at and one below its limit, and a rise with a clamped
       setpoint that must complete. For the first droop the LDO plant takes
       its rail from the 37.5 MHz, Q 6 package PDN, less the package droop
       and the local drop of its domain, and a regulating LDO short of its
       setpoint plus its dropout faults. ``default.ldo_rail_hold.1``,
       ``cores4.ldo_rail_hold.1`` and ``cores64.ldo_rail_hold.1`` measure
       the depth a load step's droop reaches at the rail before the edge-5
       bypass and set ``LDO_HEADROOM`` to the dropout plus that depth (2
       plus 2 codes for 1.62 codes at 32 cores): every regulating lane of
       the domain holds its setpoint, bypasses at edge 5 and never faults.
       ``default.ldo_rail_dropout.1``, ``cores4.ldo_rail_dropout.1`` and
       ``cores64.ldo_rail_dropout.1`` run the same droop one code short:
       the lanes drop out from the crossing's sample, fault, stall until
       their bypass has lasted ``LDO_SWITCH`` cycles, are logged and raise
       the interrupt, with the per-core rule and its fault exemption judged
       at every edge. ``default.droop_random.11``, ``cores4.droop_random.12``
       and ``cores64.droop_random.13`` (``--opt ldo=1 --opt ldo_rail=1``) and
       ``default.resonance.12`` (``--opt ldo=1``) run random droops and the
       resonance with the rails coupled and the per-core rule at every edge.
   * - L-4
     - An overcurrent sags a regulating core below its requirement. The
       synchronizer, the latch and the switch time leave it there for about
       19 cycles at full frequency, and the site sensors, which watch the
       rail, do not react.
     - medium
     - The fault forces the core's throttle to level 3 from the edge it
       latches until its bypass has lasted ``LDO_SWITCH`` cycles.
     - ``default.ldo_fault.1``, ``cores4.ldo_fault.1`` and
       ``cores64.ldo_fault.1`` check the stall edge by edge, the bypass, the
       sticky bit, the log entry and the interrupt.
   * - L-5
     - Eight cores fault at one edge while other sources keep the arbiter
       busy. Loading one event per cycle into a holding register that is
       still full drops seven of them.
     - medium
     - A pending mask holds every fault not yet logged, and the lowest core
       is loaded only when the holding register is empty or being taken.
       The LDO unit is a new event source at the end of the arbiter order.
     - ``default.ldo_fault_log.1``, ``cores4.ldo_fault_log.1`` and
       ``cores64.ldo_fault_log.1`` fault many cores at one edge while sensor
       faults and stray responses keep the arbiter busy, and check that
       every fault is logged once, in core order.

Phase-aligned clock stretching
------------------------------

The phase-aligned clock stretching of release 1.2 was reviewed in the same
way before its RTL was written, by a reviewer who worked the loop through by
hand and with a small floating-point model.

.. list-table::
   :header-rows: 1
   :widths: 6 30 7 30 27

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - P-1
     - With the error taken as ``Q``, a phase lead gives ``Q > 0`` and the
       update pushes ``θ`` further ahead, so the loop settles half a turn
       off with ``I = -A/2``. A lock test on ``|I|`` accepts it, and every
       window lands on the supply maximum. A bit-exact model written from
       the same rule repeats the error.
     - high
     - The error is ``-Q``. Lock and requests compare signed ``I`` with the
       threshold, and ``I <= 0`` is out of lock.
     - ``tb_phase.1`` to ``.9`` drive a known sinusoid and check ``Iv > 0``
       in lock and every window centred on the sinusoid's minimum. The
       ``stretch`` tests (``default.stretch.1`` to ``.9`` and one at each of
       the sites1, sites16, bins2 and bins16 builds) read the supply minima
       from the PDN model, not from the sensor codes.
   * - P-2
     - ``Q`` normalized by the leading one of ``|I|`` has no bound near
       quadrature. A 400-code DVFS step under a 40-code, 6.25 MHz tone threw
       the phase by up to 2.4 turns in one cycle and broke lock in every
       seed.
     - high
     - ``-Q`` is normalized by the leading one of ``max(|I|, |Q|)``, so
       ``e`` stays within -2 to 2 at any phase and the gain near lock is
       unchanged.
     - ``phase_dvfs_step`` (``default.1``, ``sites1.2``, ``sites16.3``,
       ``bins2.4``, ``bins16.5``) steps the home domain's regulator by 384
       codes down and up under a locked 6.25 MHz tracker and checks that
       lock is kept and the windows are aligned after each step. The lane
       proof shows ``e`` within -2**15 to 2**15 - 1 for every input.
   * - P-3
     - Software re-centres the tracked bin after a sweep. Its averaging
       restarts, the flag drops for four blocks, the tracker stops and then
       needs up to 16,384 cycles to lock again. A tone between two bins
       loses lock the same way when the tracked bin unflags first.
     - medium
     - A tracker runs while the site is flagged or it is locked. A locked
       tracker is never reseeded by a flag drop, a settings change of its
       bin or a new ratio, and stops only by losing lock with no flag, by a
       sensor fault or by a disable.
     - ``phase_bin_reprogram`` and ``phase_bin_between`` (each at
       ``default.1``, ``sites1.2``, ``sites16.3``, ``bins2.4``,
       ``bins16.5``) keep lock while the tracked bin's word is committed
       anew and while a tone glides between two bins until their flags
       trade places.
   * - P-4
     - One set of shifts cannot lock every tone. The mixing ripple at
       twice the tone is too large relative to ``I`` at 1.5 MHz with a
       fixed filter, and a slower filter took 81,000 cycles. At ``R = 64``
       the lock time is 2.6 periods of a 62.5 kHz tone.
     - medium
     - The lock figure applies to the alignment tones (``R = 4``, 6.25 to
       37.5 MHz). The shifts are offsets from a base set by the leading one
       of the seed, and lower tones' lock times are measured and reported.
     - The ``stretch`` tests check lock within 16,384 cycles of the flag at
       the four alignment tones, seeded half a bin spacing off.
       ``default.stretch.31`` to ``.35`` (``make test``) report the lock
       times of tones down to the ``R = 64`` band, and
       ``default.stretch.39`` (``make measure``) that of 390.6 kHz at
       ``N = 4,096``.
   * - P-5
     - A site enabled while already flagged, or a stuck-at-zero fault that
       clears with the flags frozen high, starts the tracker while the
       blocker still passes the supply level. The mixer turns it into a
       rotating vector eight times ``I``, and lock took up to 19,200 cycles.
     - medium
     - The blocker is held preloaded while the tracker is inactive, so an
       enable or a fault clear starts it from the present sample with a zero
       output, and a tracker starts only after ``SETTLE`` cycles.
     - ``phase_enable_flagged`` and ``phase_fault_clear`` (each at
       ``default.1``, ``sites1.2``, ``sites16.3``, ``bins2.4``,
       ``bins16.5``) check that no tracker starts before the settle count
       and that each locks within 16,384 cycles plus the settle count.

The cases below were found while the trackers were built and verified.

.. list-table::
   :header-rows: 1
   :widths: 6 30 7 30 27

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - P-6
     - The lead term counted the sensor delay from the edge that samples a
       code, one cycle after the cycle whose voltage the code carries. At
       37.5 MHz the window was centred 1 to 1.5 cycles after the supply
       minimum, and stretch covered two minima in three.
     - medium
     - The delay is counted from the cycle in which the code is presented,
       so ``D_in + D_out`` is 7 and the lead term is ``(7 + L) F``.
     - ``default.stretch.1``, ``.2`` and ``.9`` and ``sites1.stretch.11``
       at 37.5 MHz, and ``tb_phase.1``, ``.3`` and ``.7``.
   * - P-7
     - With a lock count of 256, a noisy 6.25 MHz tone passed the lock test
       during pull-in, with ``Iv`` at two thirds of its final value, and
       lost lock again 772 cycles later.
     - low
     - The default lock count is 1,024 cycles. No loss was seen in 600
       pull-ins at 20 dB, and the slowest lock stays near 11,600 cycles.
     - ``tb_phase.162``, the seed that lost lock, now passes.
   * - P-8
     - A locked tracker whose tone jumped from 25 to 12.5 MHz never lost
       lock. The beat between the tone and the oscillator swept the vector
       through the good region once a beat period, which restarted the run
       of bad cycles, so the tracker kept requesting stretch at random
       phases.
     - medium
     - In lock, the count rises on a bad cycle and falls on any other, so
       lock is lost once bad cycles outnumber the others by ``UNLOCKN``.
     - ``phase_jump`` (``default.1``, ``sites1.2``, ``sites16.3``,
       ``bins2.4``, ``bins16.5``) checks the loss, the lost event and the
       new lock on the other bin.
   * - P-9
     - The normalized error can reach -2**15 when ``-Q`` lies just below
       the next power of two, which a bound of ``|e| < 2**15`` excludes.
     - low
     - The specification gives the range -2**15 to 2**15 - 1, which still
       fits 16 bits.
     - The lane proof (``make formal``, ``phase``) checks the range, and its
       cover reaches -2**15.

The cases below were found in the review of release 1.2 and fixed in release
1.3.

.. list-table::
   :header-rows: 1
   :widths: 6 30 7 30 27

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - P-10
     - At ``R = 64`` (391 and 195 kHz) a tracker declared lock after 2,613
       to 8,646 cycles near its seed's frequency, off the tone, and then
       requested stretch at the wrong phase. The lock counts were fixed
       numbers of cycles while the filters scale with the tone, so a tone
       not yet pulled in stayed in the good region for longer than the
       count.
     - high
     - The lock and unlock counts are in units of ``2**LS`` cycles, with
       ``LS = min(max(K - 6, 0), 8)``, and lock is gained only while ``F``
       is clear of its clamp edges. The tones from 3.125 MHz up keep their
       counts in cycles.
     - ``tb_phase.51`` to ``.55`` and ``tb_phase_2.56`` lock tones from
       3.125 MHz at ``R = 8`` down to 195 kHz at ``R = 64`` and fail on a
       lock gained with ``F`` outside the lock band or windows that miss the
       minimum. ``tb_phase.65`` and ``.66`` hold ``F`` at a clamp edge with
       a tone beyond the range and expect no lock, and ``tb_phase.41``,
       ``tb_phase.42`` and ``tb_phase_2.43`` switch the tone off before the
       seed and expect none. ``default.stretch.31`` to ``.35`` and ``.38``
       judge the same at the top level.
   * - P-11
     - At ``K = 10`` and above the integral step ``(e * 2**18) >> KIS``, with
       ``KIS`` held at 31, rounded every positive step below 2**13 to 0 and
       every negative one to -1 or less. ``F`` then either stood still with
       a static phase error of about 16 degrees or ramped through the tone
       at one unit per cycle, which left the vector in the good region for
       about 26,000 cycles, long enough to pass a scaled lock count at 195
       kHz. A bit-exact model of one tracker showed both.
     - high
     - The integrator ``Fx`` keeps 8 fraction bits below ``F`` and ``KIS``
       goes up to 39.
     - ``tb_phase.54``, ``.55`` and ``tb_phase_2.56`` at ``R = 64``.
   * - P-12
     - With its reset value, ``PHASE_RANGE`` reached half a bin spacing only
       at ``R = 4`` and ``N = 128`` or more, so a tone half a bin off a bin
       of a 64-sample block could not be reached. An absolute range wide
       enough for that would let a tracker at ``R = 64`` and ``N = 4,096``
       wander across hundreds of bins.
     - medium
     - ``RANGE`` is in 1/256 of the tracked bin's spacing, reset 256. The
       range ``G = (RANGE * RECIP(R)) >> log2 N`` is formed at the seed by
       an issue of its own on the shared multiplier, ahead of the seed.
     - ``tb_phase.61`` to ``.64`` reach a tone half a bin spacing off with
       the reset value at ``N = 64`` and 4,096, at ``R = 4`` and 64, and
       check ``F`` within the range.
   * - P-13
     - The DC blocker at ``DCS = 8`` leads the 390 kHz tone by 32 degrees
       and the 195 kHz tone by 52 degrees, and the loop locks to the
       blocker's output, so the supply minimum falls outside a window of
       ``W = 64`` even for a lock exactly on the tone.
     - medium
     - The blocker's shift is ``DS = min(DCS + LS, 15)``, which keeps its
       lead below 4.6 degrees for every tone of the passband.
     - ``tb_phase.51`` to ``.55`` and ``tb_phase_2.56`` expect ``Iv`` at
       the blocker's gain with its shift grown with the base and judge the
       windows against the minimum, and so do ``default.stretch.31`` to
       ``.35`` at the top level.
   * - P-14
     - The top level kept a copy of the decimator's ratio register for the
       trackers, equal to it only by an assertion.
     - low
     - ``wk_decim`` shows the ratio in force on ``o_ratio``, which the
       trackers take.
     - ``default.stretch.31`` to ``.35``, whose seeds take ``R`` from 8 to
       64 and whose stretch is compared with the reference model at every
       edge.

Budget sharing between sockets
------------------------------

The budget sharing of release 1.3 was reviewed in the same way before its
RTL was written, by a reviewer who worked the protocol through by hand and
with two small scripts, at ``P`` = 400, ``F`` = 100, a control period of
4,000 cycles and a link latency within one period.

.. list-table::
   :header-rows: 1
   :widths: 6 30 7 30 27

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S-1
     - Sharing disabled was the reset state, so a socket reset in
       mid-operation came back uncapped. Sockets 0 and 1 hold 200 each,
       socket 1 is reset, and its first pass grants its local 350, which
       makes 550 against ``P`` = 400.
     - high
     - A strap selects sharing at reset. With it high the block leaves
       every reset with sharing enabled and ``S = F``, ``F`` resetting to a
       build parameter, and only a register write disables sharing. The
       socket ID and count are straps too.
     - ``small.share_member_reset.1`` resets a member at a random point of
       the period and ``small.share_coord_reset.1`` resets socket 0 in
       mid-traffic, both with the strap high and the platform sum checked at
       every edge. ``small.share_coord_reset.2`` and the second half of
       ``share_member_reset`` disable and enable a socket instead. Neither
       test reads ``SHARE_CTRL``, nor ``SHARE_S`` before the socket is back
       in contact, so the state the socket leaves reset in is judged by its
       reference model and the platform sum. Those registers are read by
       ``small.share_s2_retry_reset.1`` (``SHARE_CTRL`` = 1 at a member just
       after its reset), ``small.share_reset_first_cycle.1`` (``SHARE_S`` =
       ``F`` in the first cycle after a reset) and
       ``small.share_reset_one_edge.1`` and ``.2`` (``SHARE_CTRL.ENABLE`` = 1
       and ``S`` = ``F`` at every socket after a reset of one edge).
       ``small.share_gap_mid_frame.1`` to ``.4`` reset or disable a member
       and socket 0 after a few beats of a frame, and check the drop
       counters, the fall to ``F`` and the return against the references.
   * - S-2
     - A retry reused the sequence number. The member applied grant 3
       (300) and its answer was in flight, the member restarted, the
       coordinator's retry of 3 crossed the answer, which cleared the
       outstanding grant, the retry was applied, and the member's report of
       none then set ``C_1`` = 100 while socket 0 was raised to 300.
     - high
     - Every grant has a new sequence number, retries included. Only a
       report that answers the newest grant lowers ``C_s`` to
       ``max(F, H)``, and any other report keeps the pending value.
     - ``small.share_audit_s2_crossing.1`` drives the case as given. The
       answer to a grant crosses its retry, the member restarts while the
       retry waits in socket 0's transmitter, and ``C_1`` and
       ``SOCK_PENDING`` are read after the stale answer and after the
       restarted member's first report, each of which must leave ``C_1`` at
       the retry's value. ``small.share_s2_retry_reset.1`` resets the member
       with a retry in flight, but the answer to the first grant is lost on
       the cut, so no stale answer crosses the retry, and ``C_1`` is read
       only after the socket is back in contact. The protocol model's run
       ``fault-retry-same-seq`` (``make model``) must find the error when a
       retry keeps its number.
   * - S-3
     - The start quiet time used the present contact timeout. A member
       holding a grant with a 40-period timeout behind a cut link kept 300
       until period 40.5, while a restarted coordinator with a 4-period
       timeout raised socket 0 to 300 at period 8.
     - high
     - The start quiet time is the largest timeout that a grant can carry
       plus three periods.
     - ``small.share_s3_start_quiet.1`` cuts a member that holds a grant
       with ``T`` = 40, then disables the coordinator, lowers its timeout to
       4 and enables it again. It checks that the member falls before the
       start quiet time ends, the platform sum at every edge, and the shares
       after the heal. The model's run ``fault-start-no-fall`` must find the
       error when the start quiet time ignores the member's fall.
   * - S-4
     - A quiet time of the timeout plus two periods ignored the allocation
       pass. A member timing out a cycle after the capping unit sampled
       ``S`` kept its grants a further period and a pass, about 1,009 cycles
       past the reclaim.
     - high
     - The quiet time is the timeout plus three periods, counted from the
       grant's last beat accepted at the port, and ``H`` counts a pass in
       progress.
     - ``small.share_audit_s4_last_grant.1`` makes the member take its last
       grant a few cycles after its pass starts, with no grant after it,
       cuts both directions, and reads ``C_1`` against the member's ``H``
       until the reclaim, which must come after ``H`` falls to ``F``.
       ``small.share_s4_fall_after_pass.1`` sets a down latency meant to
       place the grant, and so the fall, just after a pass start, and
       judges the reclaim edge with the coordinator reference and the
       platform sum. It logs the phase it reached but does not check it.
       The model's run ``fault-quiet-no-fall`` must find the error when the
       quiet time ignores the member's fall.
   * - S-5
     - The socket count could change at run time. Raising it from 2 to 3
       added ``C_2 = F`` with ``C_0 + C_1`` already at ``P``, and lowering
       it dropped a socket that still held its share.
     - high
     - The socket count is a strap.
     - ``small.sockets.1`` and ``small.share_counts.1`` run one socket,
       ``sockets2.sockets.3`` two on the ``sockets2`` build (``NUM_SOCKETS``
       = 2), and ``small.share_exact.1`` eight, the ``NUM_SOCKETS`` of the
       small build, each with every ``S`` against the reference fill.
       ``make lint`` and ``make test`` include the ``sockets2`` build.
       ``small.share_regs_errors.1`` writes ``SHARE_STRAPS`` with other
       counts, expects ``PSLVERR`` and an unchanged value, and checks that
       ``P`` is still judged against the strapped count.
   * - S-6
     - Adaptation in three epochs could not be met: the report's wait, the
       coordinator's epoch, the decrease's round trip and an increase held
       to the next epoch took about 3.3 epochs at 10 periods.
     - medium
     - An increase cut short by the headroom is issued again as soon as an
       answer frees budget. The figure holds at the default epoch with the
       fabric's latency at most a period.
     - ``small.share_adapt.1`` steps the demand of each of two sockets at
       the default epoch, with the fabric's latency up to a period and no
       loss, and fails a step whose shares are not at the reference fill
       within three epochs. ``small.share_held_increase.1`` swaps two
       demands so that a raise is held, and checks that the held increase
       is issued before the next epoch and that the shares are at the
       reference two periods later. In ``make measure``,
       ``small.share_adapt.12`` checks the figure at eight sockets and
       ``small.share_adapt.11`` reports the time at 10% loss.
   * - S-7
     - Reclaim and start set ``C_s`` to the coordinator's ``F`` while a
       member fell to its own. With floors 100 and 200, a reclaimed member
       holding 200 and socket 0 at 300 made 500.
     - medium
     - Grants carry the coordinator's ``F``, and a member falls to the
       lower of its own and the granted ``F``. Reclaim sets
       ``C_s = max(F, F_s)``. A mismatch is logged and interrupts, and a
       higher floor that is never heard is outside the guarantee, which
       the specification says.
     - ``small.share_floors.1`` gives the member a floor of 1,200 against
       the coordinator's 1,000. It checks the floor interrupt, the mismatch
       bits of ``SHARE_COORD`` and ``SOCK_STATE``, that the interrupt is not
       raised again for the same ``F``, and that the reclaim sets ``C_1`` to
       1,200. Socket 0's demand stays well below ``P`` less ``C_1``, so the
       platform sum has room and would not show a reclaim at the lower
       floor. ``small.share_gap_low_floor.1`` gives the member a floor of
       800 against 1,000, cuts the link, and reads ``S`` and ``H`` at 800
       (the lower floor) and ``C_1`` at 1,000 after the reclaim.
   * - S-8
     - With the coordinator-to-member direction cut, reports kept the
       socket in contact while its grant was retried for ever, so ``C_1``
       stayed at 200 after the member fell to 100, and 100 was never lent.
     - medium
     - A socket leaves contact when a grant goes unanswered for the loss
       time or eight in a row are unanswered, whichever direction is cut.
       After the quiet time it is reclaimed, and it returns to contact only
       by answering a probe of ``F``.
     - ``small.share_contact.1`` cuts a member in both directions,
       ``small.share_contact.2`` only the grants to it (the case of the
       finding) and ``small.share_contact.3`` only its reports. They check
       the member's fall and ``H`` against the contact timeout where the
       grants are cut, the excess given to the others within the
       contact-loss figure, the events and interrupts, and the return to
       contact within four epochs of the heal. ``small.share_cuts.1`` runs
       the three cuts in turn with the
       coordinator reference and the return after each heal. In those runs
       the socket leaves contact at its loss time.
       ``small.share_review2_eight_unanswered.1`` (answers lost) and ``.2``
       (grants cut) set the loss time long and the retry time short, so the
       socket leaves at its eighth unanswered grant, which is counted but
       not sent, well before the loss time. They check the edge of the
       leave, ``SOCK_STATE`` (8 unanswered, newest number 10), that no
       grant frame follows, the reclaim's probe number and the return.

The protocol model (``make model``) found four more cases in the rules as
first written, each with a member's report that the link held while the
member fell or the coordinator restarted. The specification gives each
sequence in its subsection "Protocol model".

.. list-table::
   :header-rows: 1
   :widths: 6 30 7 30 27

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S-9
     - A held answer from before a socket's reclaim set ``C_0`` = 2 after
       ``P`` had been lowered to 2, so the sum of ``C`` was 3.
     - high
     - In ``OUT`` a report, an answer too, leaves ``C_s`` as it is.
     - ``small.share_cx_out_answer.1`` holds the member's answer in its
       transmitter while its socket is reclaimed, lowers ``P``, releases the
       answer, and checks that ``C_1`` keeps the reclaimed value. It does
       not check that the report taken after the release is the held
       answer. ``small.share_review2_out_answer.1`` and ``.2`` do: after the
       release ``SOCK_REPORT_H``, ``_D`` and ``_F`` read the held answer's
       values and ``SOCK_STATE`` stays ``OUT`` with ``C_1`` at the reclaimed
       value. At the top level the held answer always names a number older
       than the probe's, so it arrives as a report that answers nothing. The
       model's run ``fault-out-answer-hold`` must find the error.
   * - S-10
     - After a coordinator restart, a member's report naming a grant from
       before its fall answered a new raise, and ``C_0`` fell to 1 with the
       raise in flight.
     - high
     - A member's fall clears its applied bit, so no later report names a
       grant from before it.
     - ``small.share_audit_first_report.1`` reads ``SHARE_MEMBER`` after the
       member's fall and checks that the applied bit is clear.
       ``small.share_cx_restart_report.1`` holds a report from before the
       fall across a coordinator restart and checks that it leaves the
       socket out, but it does not arrange for that report to name the new
       probe's number, so it reproduces the case only if the numbers happen
       to match. ``small.share_review2_restart_report.1`` arranges it: the
       held report names probe 1, the reclaimed socket's probe number, and
       must leave the socket ``OUT``. At the top level a report from before
       the fall can only be the first one after the reclaim, so the step
       with a raise in flight uses a report sent after the probe. The
       model's run ``fault-fall-keeps-ack`` must find the error.
   * - S-11
     - A report sent before a member's fall returned its socket to contact
       while the member lagged, and after a raise and a retry a lagging
       report was taken as an answer.
     - high
     - The first report taken after a reclaim, or after the start quiet
       time, does not return the socket to contact.
     - The model's run ``fault-first-report-returns``, and
       ``small.share_audit_first_report.1``, in which an answer to grant 1
       held across its member's fall and a coordinator restart is the
       first report after the reclaim, names the new probe number, and must
       leave ``SOCK_STATE`` at ``OUT``. ``small.share_gap_probe_spell.1``
       loses nine probes in a row and checks that the number stays the
       spell's first and that the held report leaves the socket out. The
       rest of the model's sequence (a raise and its retry crossing a
       lagging report) cannot occur once every probe of a spell carries one
       number, so no top-level test runs it.
   * - S-12
     - Probe numbers advanced while a socket was out of contact, so a
       report of an old probe answered a new one after the numbers wrapped.
     - high
     - Every probe of one spell out of contact carries the same number.
     - ``small.share_cx_probe_number.1`` keeps a socket out over several
       epochs with probes and reports lost in turn. It checks that at least
       four probes are sent, that ``SOCK_STATE`` still shows the spell's
       first number, that the socket stays out while its reports are cut,
       and that it returns once both directions heal. The coordinator
       reference checks the number of every probe. The model's run
       ``fault-probe-new-number`` must find the error.
