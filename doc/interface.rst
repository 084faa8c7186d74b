Winkler-PCU interface specification
===================================

Winkler-PCU is a droop-response and power-capping controller for a CPU of
``NUM_CORES`` cores in eight voltage-frequency domains. It samples a supply
sensor at every site each cycle, throttles the cores of the affected domains
within five cycles of a first droop, divides a package power budget among the
cores once every control period, and steps each domain's voltage and frequency
through a regulator and a clock generator in a safe order. From release 1.1 it
also drives the integrated LDO of every core, which can hold the core below
its domain's rail, and from release 1.2 it can stretch the clock of a
domain in phase with a supply resonance that it tracks. From release 1.3 the
blocks of several sockets can share one platform power budget over a
sideband link. Software programs and observes it through an APB4 slave.

This document specifies what you see at the ports and in the registers. It is
complete enough to write a reference model from. Names in ``code`` are port,
register or field names. Numbers are decimal unless written in hexadecimal
with an ``0x`` prefix.


Parameters
----------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Values supported
     - Meaning
   * - ``NUM_CORES``
     - 32
     - 4, 32, 64
     - Cores. Core ``c`` belongs to domain ``floor(c * 8 / NUM_CORES)``.
   * - ``NUM_SITES``
     - 8
     - 1, 8, 16
     - Sensor sites.
   * - ``NUM_BINS``
     - 8
     - 2, 8, 16
     - Goertzel bins per site.
   * - ``NUM_SOCKETS``
     - 8
     - 2, 8
     - Entries of the coordinator's table. The socket count is at most this.
   * - ``SHARE_FLOOR_RESET``
     - 1,000
     - 0 to 2**22 - 1
     - Reset value of the floor ``F``, in power units.

The number of domains (8), operating levels (8) and activity classes per core
(4) is fixed. At ``NUM_CORES = 4`` the cores sit in domains 0, 2, 4 and 6, and
domains 1, 3, 5 and 7 have no cores. Such a domain is called empty.

Ports
-----

Every port is synchronous to ``i_clk`` except ``i_therm_trip`` and
``i_ldo_fault``, and the straps ``i_socket_id``, ``i_socket_count`` and
``i_share_strap``, whose timing `Straps and enable`_ gives. Arrays are
packed, element 0 in the least significant bits.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``i_clk``
     - in
     - 1
     - Clock, 400 MHz. It is also the sensor sample rate.
   * - ``i_rst_n``
     - in
     - 1
     - Synchronous reset, active low, already synchronized to ``i_clk``.
   * - ``i_sense_code``
     - in
     - NUM_SITES x 10
     - Sensor code per site, higher code for higher voltage.
   * - ``i_sense_valid``
     - in
     - NUM_SITES
     - The site's code is valid in this cycle.
   * - ``i_core_events``
     - in
     - NUM_CORES x 4 x 2
     - Activity count per class per core per cycle. Reserved for telemetry.
   * - ``i_core_req_level``
     - in
     - NUM_CORES x 3
     - Operating level requested by each core.
   * - ``i_core_boost_req``
     - in
     - NUM_CORES
     - Boost request per core.
   * - ``o_core_boost_ack``
     - out
     - NUM_CORES
     - Boost admitted for the present period.
   * - ``o_core_throttle``
     - out
     - NUM_CORES x 2
     - Throttle level per core: 0 none, 1 light, 2 heavy, 3 full stall.
   * - ``o_core_grant``
     - out
     - NUM_CORES x 16
     - Power grant per core, in power units.
   * - ``i_domain_temp``
     - in
     - 8 x 10
     - Temperature per domain. Reserved for telemetry.
   * - ``i_therm_trip``
     - in
     - 1
     - Thermal trip pin, asynchronous, active high. See `Clock and reset`_
       for its minimum high time.
   * - ``o_clk_stretch``
     - out
     - 8
     - Clock-stretch request per domain.
   * - ``o_ldo_regulate``
     - out
     - NUM_CORES
     - LDO of the core regulates. Low is bypass.
   * - ``o_ldo_vid``
     - out
     - NUM_CORES x 8
     - LDO setpoint per core, a VID code.
   * - ``i_ldo_fault``
     - in
     - NUM_CORES
     - LDO fault per core, asynchronous, active high. See `Clock and reset`_
       for its minimum high time.
   * - ``o_vr_cmd_valid``
     - out
     - 8
     - Regulator command valid per domain.
   * - ``o_vr_cmd_vid``
     - out
     - 8 x 8
     - Commanded voltage code (VID).
   * - ``i_vr_cmd_ready``
     - in
     - 8
     - Regulator accepts the command.
   * - ``i_vr_rsp_valid``
     - in
     - 8
     - Regulator response, one cycle.
   * - ``i_vr_rsp_vid``
     - in
     - 8 x 8
     - VID in force when the response is given.
   * - ``i_vr_rsp_error``
     - in
     - 8
     - The command failed.
   * - ``o_cg_cmd_valid``
     - out
     - 8
     - Clock-generator command valid per domain.
   * - ``o_cg_cmd_ratio``
     - out
     - 8 x 6
     - Commanded frequency ratio code.
   * - ``i_cg_cmd_ready``
     - in
     - 8
     - Clock generator accepts the command.
   * - ``i_cg_rsp_valid``
     - in
     - 8
     - Clock-generator response, one cycle.
   * - ``i_cg_rsp_ratio``
     - in
     - 8 x 6
     - Ratio in force when the response is given.
   * - ``i_cg_rsp_error``
     - in
     - 8
     - The command failed.
   * - ``i_psel``, ``i_penable``, ``i_pwrite``
     - in
     - 1 each
     - APB4 control.
   * - ``i_paddr``
     - in
     - 16
     - APB4 byte address. Bits [1:0] are ignored.
   * - ``i_pwdata``
     - in
     - 32
     - APB4 write data.
   * - ``i_pstrb``
     - in
     - 4
     - APB4 write strobes.
   * - ``i_pprot``
     - in
     - 3
     - APB4 protection. Ignored.
   * - ``o_prdata``
     - out
     - 32
     - APB4 read data.
   * - ``o_pready``
     - out
     - 1
     - APB4 ready.
   * - ``o_pslverr``
     - out
     - 1
     - APB4 error, valid while ``o_pready`` is high.
   * - ``o_irq``
     - out
     - 1
     - Interrupt, active high, level.
   * - ``i_socket_id``
     - in
     - 4
     - Strap, this block's socket ID. Socket 0 runs the coordinator.
   * - ``i_socket_count``
     - in
     - 4
     - Strap, the number of sockets, 1 to ``NUM_SOCKETS``.
   * - ``i_share_strap``
     - in
     - 1
     - Strap, sharing enabled at reset.
   * - ``o_link_tx_valid``
     - out
     - 1
     - Link transmit beat valid.
   * - ``o_link_tx_sof``
     - out
     - 1
     - First beat of a frame.
   * - ``o_link_tx_data``
     - out
     - 16
     - Link transmit beat.
   * - ``i_link_tx_ready``
     - in
     - 1
     - The link accepts the beat.
   * - ``i_link_rx_valid``
     - in
     - 1
     - Link receive beat valid. There is no back-pressure.
   * - ``i_link_rx_sof``
     - in
     - 1
     - First beat of a frame.
   * - ``i_link_rx_data``
     - in
     - 16
     - Link receive beat.

No output depends combinationally on an input.

Clock and reset
---------------

There is one clock and one reset domain. While ``i_rst_n`` is low at a rising
edge, every register of the block takes its reset value at that edge. The
inputs are then ignored, and the following outputs are low: ``o_pready``,
``o_pslverr``, ``o_vr_cmd_valid``, ``o_cg_cmd_valid``, ``o_core_throttle``,
``o_clk_stretch``, ``o_core_boost_ack``, ``o_core_grant``, ``o_ldo_regulate``,
``o_ldo_vid``, ``o_irq``, ``o_link_tx_valid``, ``o_link_tx_sof`` and
``o_link_tx_data``. No
port accepts a transfer while in reset, so a regulator or clock-generator
response that arrives during reset is lost, and a command that was valid when
reset was asserted is withdrawn.

The first cycle in which ``i_rst_n`` is sampled high is cycle 0, so the edge
that ends cycle -1 is the last reset edge. Register reset values are given in
the register map. Every sequencer starts disabled, so nothing is sent to a
regulator or clock generator until software enables the sequencers.

The thermal trip pin passes through a two-flop synchronizer. Its value is
readable in ``THERMAL`` three cycles after it changes. The LDO fault pins pass
through synchronizers of the same kind (see `Per-core LDO control`_). Hold
each of these pins high for at least two ``i_clk`` periods, because a shorter
pulse can fall between two rising edges and be missed.

APB access around reset
~~~~~~~~~~~~~~~~~~~~~~~

``o_pready`` and ``o_pslverr`` are low, and ``o_prdata`` is 0, in every cycle
that follows a reset edge, cycle 0 included. No APB transfer completes in
these cycles, whatever the bus does. The APB rules at the edges of a reset are
as follows:

- Assertion. The outputs are registered, so in the cycle in which ``i_rst_n``
  first goes low they still show what the edge before registered. A transfer
  that was due to complete in that cycle completes there with its usual
  ``o_pready``, ``o_pslverr`` and ``o_prdata``. A write that completes there
  leaves no trace, because the reset at the edge that ends the cycle wins. The
  result is the same as a write followed by the reset.
- Setup phase during reset. A setup phase in a cycle in which ``i_rst_n`` is
  low is not taken. Its access phase gets no ``o_pready`` while in reset and
  so reaches cycle 0, where the next rule applies. The same holds for a read
  whose wait state was cut by the reset.
- Access phase over the release. When ``i_psel`` and ``i_penable`` are high in
  cycle 0, ``o_pready`` is low in cycles 0 and 1 and high in cycle 2, for a
  read and a write alike, so the transfer has two wait states. It is judged in cycle 1,
  from the address, data and state of that cycle, and a read returns the value
  of cycle 1. ``o_pslverr`` is high in cycle 2 exactly when the transfer
  breaks a rule of `APB4 transfers`_, and ``o_prdata`` then carries the read
  data, or 0 for a write or an error. A write takes effect at the edge that
  ends cycle 2. A master that is reset with the block drops such a transfer
  instead, and then nothing of it takes effect.
- Setup phase in cycle 0. The transfer is a normal one. A write is judged in
  cycle 0 and completes in cycle 1 with no wait state, and a read is judged in
  cycle 1 and completes in cycle 2 with one.

Timebase
--------

A 64-bit timestamp counts cycles. It is 0 in cycle 0 and increments by one
every cycle. The control period is 4,000 cycles (10 us). The period strobe is
high in every cycle whose timestamp is 3,999 modulo 4,000, so the first strobe
is in cycle 3,999. Shadowed settings are applied at the rising edge that ends a
strobe cycle, and the allocation pass of that period starts in the next cycle.

First-droop path
----------------

Calibration
~~~~~~~~~~~

Every site has a calibration offset ``OFFSET`` (signed, 11 bits, in code units)
and gain ``GAIN`` (unsigned, 14 bits, 12 fraction bits, so 0x1000 is 1.0).
For a code ``x`` the full-precision value is

``F = x * GAIN + 2048 - OFFSET * GAIN``

and the calibrated sample is ``C = floor(F / 4096)``, which is
``round((x - OFFSET) * GAIN / 4096)`` with halves rounded up. The comparators
use ``C`` without saturation. The sample passed on to the spectrum path is
``C`` saturated to 0 to 4,095. One calibrated LSB is 1/16 of a VID step, so a
voltage of VID ``v`` reads as ``16 * v`` when the calibration is exact.

Pipeline
~~~~~~~~

Let a code be sampled at rising edge ``n``. Its calibrated value is formed at
edge ``n+1``, the site level it gives is registered at edge ``n+2``, the domain
levels at edge ``n+3``, and ``o_core_throttle`` and ``o_clk_stretch`` show the
result after edge ``n+4``. A crossing is therefore seen at every core of every
domain in the site's mask within five rising edges, counting the one that
samples the code.

The calibration, thresholds, hysteresis, site enable, home domain and the
nominal voltage of the home domain pass through two preparation registers,
because the calibration constant needs a multiply of its own. A change that
takes effect at edge ``w`` is used by the pipeline from edge ``w+3`` on. The site masks and the droop times are used from edge ``w+1`` on.

Comparators
~~~~~~~~~~~

The reference of a site is ``R = 16 * NV``, where ``NV`` is the nominal VID of
the site's home domain (see `Nominal voltage`_). Each site has two comparators
``k = 1, 2`` with a threshold ``THRESHk`` and a hysteresis ``HYSTk`` (12 bits
each, calibrated units). The trip point is ``T = max(0, R - THRESHk)`` and the
release point is ``T + HYSTk``, computed to 13 bits without saturation.

A comparator is a flag. For each evaluated sample, a clear flag sets when
``C < T``, and a set flag clears when ``C >= T + HYSTk``. The site level is 2
when flag 2 is set, else 1 when flag 1 is set, else 0.

A sample is evaluated when its valid bit is high, the site is enabled, and the
site is not in fault after this sample's fault update. A sample that is not
evaluated leaves both flags unchanged, except that a fault or a disabled site
clears both flags and forces the level to 0. A missing sample is replaced by
the last valid calibrated sample on the spectrum path.

Missing and stuck samples
~~~~~~~~~~~~~~~~~~~~~~~~~

Every enabled site keeps three counts, each saturating at 65,535, and the last
valid code (0 after reset):

- ``miss`` counts consecutive cycles with the valid bit low and is 0 after a
  valid cycle.
- ``same`` counts consecutive valid samples whose code equals the last valid
  code and is 0 after a valid sample with a different code. Invalid cycles
  leave it unchanged.
- ``good`` counts consecutive good samples while the site is in fault.

With the limits ``MISS_LIMIT``, ``STUCK_LIMIT`` and ``GOOD_LIMIT`` (16 bits
each), the missing condition is ``MISS_LIMIT != 0 and miss >= MISS_LIMIT`` and
the stuck condition is ``STUCK_LIMIT != 0 and same >= STUCK_LIMIT``, both after
the counts are updated for the present cycle. A good sample is a valid sample
for which the stuck condition is false.

The counts, the conditions and the fault state of a sample are updated at
the edge that samples its code (edge ``n``). A site enters fault at the edge
at which either condition becomes true. While
either condition holds, ``good`` is 0. While the site is in fault and neither
condition holds, a good sample increments ``good`` and an invalid cycle sets it
to 0. The fault clears when ``good`` reaches ``max(GOOD_LIMIT, 1)``, and
``good`` returns to 0.

``FAULT_MISS_STATUS`` bit ``s`` is set at every edge at which site ``s`` has
the missing condition, and ``FAULT_STUCK_STATUS`` likewise for the stuck
condition. Both are sticky and cleared by software. The ``SENSE_FAULT``
interrupt status is set at the edge at which any site enters fault. A disabled site has all
counts and its fault at 0, and keeps its last valid code unchanged.

Domain levels
~~~~~~~~~~~~~

Every site has a domain mask ``SITE_MASK``. The input of domain ``d`` in a
cycle is the highest site level over the sites whose mask has bit ``d`` set,
or 0 if there is none. Conflicting sites therefore resolve to the highest
request. A domain has a level ``L`` from 0 to 3, an escalation flag ``E``, an
escalation base ``B``, a persistence count ``P`` and a hold count ``H``, all 0
after reset. The floor of a domain is ``B`` when ``E`` is set, and ``L``
otherwise. At every edge, with input ``I``, ``ESC_TIME`` and ``HOLD_TIME``:

1. If ``I > L``: ``L`` becomes ``I``, and ``E``, ``P`` and ``H`` become 0.
2. Else if ``L > 0`` and ``I >= floor``: ``H`` becomes 0. If ``L < 3`` and
   ``ESC_TIME != 0``, ``P`` increments, and when it reaches ``ESC_TIME`` the
   level escalates: ``L`` becomes ``L + 1``, ``P`` becomes 0, and if ``E`` was
   clear, ``E`` is set and ``B`` becomes the old ``L``. At ``L = 3``, or with
   ``ESC_TIME = 0``, ``P`` is 0.
3. Else if ``L > 0`` (so ``I`` is below the floor): ``P`` becomes 0 and ``H``
   increments. When it reaches ``max(HOLD_TIME, 1)``, ``L`` falls by one,
   ``H`` becomes 0, and ``E`` clears if the new ``L`` is at or below ``B``.
4. Else everything stays 0.

An escalated level is thus held while the inputs stay at or above the level
from which escalation began, and releases one step at a time once they fall
below it.

Domain ``d`` has an escalation event at every edge at which its level escalates
from 2 to 3, and at no other edge. Level 3 is reached only this way, because a
site level never exceeds 2. Each escalation event sets ``DROOP_ESC_STATUS`` bit
``d`` and the ``DROOP_ESCALATE`` interrupt status and raises a
``DROOP_ESCALATE`` log event (see `Event sources`_), whether or not the status
bits are already set. A domain that falls back to
level 2 and escalates again before software clears bit ``d`` therefore logs a
second event, and it sets ``IRQ_STATUS.DROOP_ESCALATE`` again if software has
cleared that bit in the meantime.

Throttle and stretch
~~~~~~~~~~~~~~~~~~~~

``o_core_throttle`` of core ``c`` is the larger of its domain's level and the
core's damping pulse (level 1), which `Damping`_ defines. It is 3 after every
edge after which the core's LDO stall bit ``Z`` is 1 (see `LDO faults`_).
``o_clk_stretch`` of domain ``d`` is high while its level is 2 or 3, and
after every edge that found the domain's predicted request high (see
`Requests`_). Both are registered and change together.

Spectrum path
-------------

Every site passes its calibrated samples through a decimator and a bank of
``NUM_BINS`` Goertzel bins. All sites share one decimation phase and one block
sequencer, so every site delivers its decimated sample in the same cycle and
every block starts and ends in the same cycle at every site.

Spectrum input
~~~~~~~~~~~~~~

The input of a site in cycle ``m`` is the calibrated sample ``C`` of the code
presented in cycle ``m - 3``, saturated to 0 to 4,095. When the valid bit was
low in cycle ``m - 3``, the last valid calibrated sample is repeated.

Decimated samples
~~~~~~~~~~~~~~~~~

The ratio ``R`` is even, from 4 to 64, so the output rate is 400 MHz / ``R``
(100 MS/s down to 6.25 MS/s). Every site delivers one decimated sample ``x``
(18 bits, signed) every ``R`` cycles. The gain from the calibrated input to
``x`` is 32 over the passband, 0.01 to 0.40 of the output rate, with an error
of at most 0.1 dB at every ``R``. Components from 0.6 of the output rate up to
200 MHz are attenuated by at least 40 dB relative to the passband, so they do
not fold onto a bin. The supply level (DC) is removed. ``x`` saturates at its
limits.

The decimator is a 2-tap input filter ``1 + z**-1`` at 400 MHz, an order-4 CIC
that decimates by ``R / 2``, a normalizing shift, and a 27-tap symmetric FIR
that compensates the droop of both and decimates by two. The FIR takes its
coefficient set and shift from a generated table, one set per ``R``, with the
residual gain of the shift folded in. A first-order DC blocker
``(1 - z**-1) / (1 - (1 - 2**-8) * z**-1)`` follows at the output rate. A
steady tone in the passband reaches ``x`` delayed by ``7.5 * R + 23.5`` cycles,
plus the small phase lead of the DC blocker.

The ratio is taken, and the decimator cleared, in the cycle in which
``wk_decim`` sees a restart (cycle ``r``). Decimated samples then appear in
cycles ``r + 20 + k * R`` for ``k = 1, 2, ...``. Reset acts as a restart with
``R = 4`` in the cycle before cycle 0. The first 20 samples after a restart
are 0 while the filters fill. After reset the DC blocker's level follows the
FIR output during those samples, and after a restart it keeps the level it
had, so the supply level never enters ``x`` as a step.

Blocks
~~~~~~

A block is ``N = 2**BLOCK_LOG`` consecutive decimated samples, ``BLOCK_LOG``
from 6 to 12 (64 to 4,096 samples). Blocks follow one another without gaps.
The block boundary is the edge that takes the ``N``-th sample of a block, that
is the edge at the end of a cycle in which the decimator's strobe is high with
the last sample. The first block after reset ends at the 1,024th decimated
sample, and the first block after an apply starts with the next sample and has
the new ``N``. ``BLOCK_COUNT`` increments at every boundary edge, and
``o_boundary`` of ``wk_goertzel`` is high in the cycle after it.

With the window on, sample ``n`` of a block (``n`` from 0) is multiplied by
the window value ``h = round(32768 * sin(pi * n / N)**2)`` and the product is
rounded to ``floor((x * h + 16384) / 32768)`` before it reaches the bins, so
the window is exact to 1/65,536. The wideband energy never uses the window.

A block of a site is valid unless it is the first block after reset, the first
block after an apply that changed ``R``, or a block during which the site was
in sensor fault (``FAULT_LIVE``) in at least one cycle. The cycles of a block
are those from the edge after the previous boundary up to and including the
cycle that ends with its own boundary edge.

Bin power
~~~~~~~~~

A bin has a 24-bit frequency word ``W`` and tunes to ``W / 2**24`` of the
output rate. For the samples ``x[n]`` of a block, windowed when the window is
on, the bin's power is

``P = |sum over n of x[n] * exp(-j * 2 * pi * W * n / 2**24)|**2``

and its result is the power word ``round(256 * log2(P / N**2)) + K``, where
``K`` is 512 with the window on and 0 without, which compensates the window's
coherent gain of one half. The wideband power of a site is ``E = sum of
x[n]**2`` over the block and its word is ``round(256 * log2(E / N))``. Power
words are signed 16-bit values with 8 fraction bits of ``log2``, so one LSB is
0.0118 dB, and a power of 0 reads as -32,768. A tone of amplitude ``A`` in
``x`` gives a bin word of about ``256 * log2(A**2 / 4)`` and a wideband word
of about ``256 * log2(A**2 / 2)``.

The accuracy target is set against an FFT of the input codes rather than of
``x``. The input cycles of a block are the ``N * R`` cycles that end
``7 * R + 24`` cycles before the cycle of the block's last sample, so that the
``R`` cycles of each decimated sample are centred ``7.5 * R + 23.5`` cycles
(the decimator's delay) before that sample's cycle. For a block whose input
over those cycles, in calibrated units and with its mean removed, is ``c[m]``,
the reference power is

``P_ref = |(32 / R) * sum over m of c[m] * h(m) * exp(-j * 2 * pi * W * m / (R * 2**24))|**2``

with ``h(m)`` the window value of the decimated sample that cycle ``m``
belongs to (1 without the window), computed in double precision, and the bin
word must be within 0.25 dB (21 LSB) of ``256 * log2(P_ref / N**2) + K`` for a
tone in the passband at least one bin spacing (``1 / N`` of the output rate)
above DC and 20 dB above the floor. The floor of a bin is the power of the same
transform over the input less its tones, plus that over the block mean, so it
includes the supply level's leakage.

The alignment matters where several lines reach a bin, because their relative
phases then set its power. With the window off, a line off the bin's grid also
reaches the bin through the side lobes of the rectangular window, and the
``N``-point transform of ``x`` weights such a line, and its image, differently
from ``P_ref``. The target therefore holds for a bin with the window off only
where every other line is at least 10 dB below the bin's tone. A stronger line
moves the bin by an amount that grows with the line and with its nearness to
the tone, so the error then has no bound. In the passband the lines of
``tb_spectrum.14``, 6 to 14 dB above the tone, move it by up to 0.29 dB at
``N`` from 64 to 256 (``make test``). A line outside the passband, which the
decimator removes, keeps its side lobe in ``P_ref`` and acts the same way.
With the window on, the same bins read within 0.08 dB at ``N`` = 64.

.. _Bin results:

Results
~~~~~~~

At each boundary every bin's last two states are kept with the settings the
block ran with (coefficient, word, ``N``, window, validity and settings tag),
so the last block before an apply is converted with its own settings. The
results of a block leave ``wk_goertzel`` one bin per cycle, bins in order from
0, the same bin at every site (``o_res_valid``, ``o_res_bin``, ``o_res``). The
wideband words of all sites follow in the next cycle (``o_wide_valid``). When
the strobe of the last sample of a block is in cycle ``t``, so that its
boundary edge ends cycle ``t``, the result of bin ``b`` leaves in cycle
``t + 24 + b`` and the wideband words in cycle ``t + 24 + NUM_BINS``. The
results of one block therefore always leave before any of the next.

A result carries the power word, the word ``W`` the bin ran with, the settings
tag of the block and an ``OK`` bit, which is set when the block was valid at
the site and the bin's ``ENABLE`` was in force during the block. Disabled
bins are still computed. The wideband word carries the tag and the block's
validity. ``BIN_POWER`` and ``WIDE_POWER`` take a result at the edge at the end
of the cycle in which it leaves and set their arrived bit.

Settings and apply
~~~~~~~~~~~~~~~~~~

The spectrum group (``SPEC_CTRL`` and every ``BIN_WORD``) is shadowed. Writing
1 to ``COMMIT.SPECTRUM`` starts a coefficient pass over every bin, one bin per
cycle, and marks the group pending from the commit edge on. The new settings
take effect together at the first boundary edge that comes at least
``L_APPLY = NUM_SITES * NUM_BINS + 40`` cycles after the edge of the commit
write. That boundary is the apply. A boundary at the commit edge itself is
never its apply. At the apply edge the ratio, block length, window, bin words,
enables and coefficients in force change, the settings tag increments by one
(modulo 256, 0 after reset), and the group stops pending, so from the next
cycle ``SPEC_ACTIVE`` and ``SPEC_STATUS`` show the new values. Every block from
the apply on runs with the new settings and the new tag, and the block that
ends at the apply edge keeps its own settings and tag.

An apply that changes ``R`` drives ``o_decim_restart`` high in the cycle after
the apply edge with the new ratio on ``o_decim_ratio``, and the decimator
restarts in that cycle. An apply that leaves ``R`` as it was does not restart
it. The ratio in force is 4 after reset.

While the group is pending, ``COMMIT.SPECTRUM`` and ``SPEC_STATUS[0]`` read 1,
and a write to any spectrum-group register, or a second commit, completes with
``PSLVERR`` and changes nothing.

A sweep run by the detection unit takes one bin over. Each sweep load sets the
bin's word, and its coefficient from the CORDIC, at the first boundary edge at
least 40 cycles after the load, and that boundary counts as an apply, so the
tag increments. A newer load before that boundary replaces the older one. When
the sweep ends, the bin returns to the word and coefficient it was committed
with, at the first boundary at which no commit is pending or at the apply of
the pending commit, which again increments the tag. While a sweep holds the
bin, a commit applies to every other bin and to the swept bin's ``ENABLE``,
and the swept bin keeps the sweep word. The tag increments once at a boundary
with more than one apply.

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - A write to ``SPEC_CTRL`` or ``BIN_WORD`` after a commit, before its
       apply
     - ``PSLVERR``, the shadow is unchanged.
   * - A write whose setup cycle is the cycle after the apply edge
     - Accepted. It changes the shadow only, and the next commit carries it.
   * - ``COMMIT.SPECTRUM`` written at a boundary edge
     - That boundary is not the apply. The wait counts from that edge.
   * - ``COMMIT.SPECTRUM`` written while a sweep load is waiting
     - Both apply at their own boundaries, or together at one boundary with
       one tag increment. A load that meets the pass takes the CORDIC first,
       and the apply timing is unchanged.
   * - A read of ``BIN_POWER``, ``WIDE_POWER``, ``SPEC_STATUS``,
       ``SPEC_ACTIVE`` or ``BLOCK_COUNT`` whose first access cycle ends at the
       edge that changes it
     - It returns the value held before that edge.
   * - A commit whose ``SPEC_CTRL`` keeps ``R``
     - No restart, and the first block after the apply is valid.
   * - A sensor fault in the cycle that ends with a boundary edge
     - The block that ends there is invalid at that site. The next block is
       not affected by that cycle.

Resonance detection and sweep
-----------------------------

The detection unit keeps an average of every bin's power and of every site's
wideband power. A bin is flagged when its average stands above the wideband
average of its site by more than a set threshold for a number of consecutive
blocks, and its flag clears when the difference stays below a lower clear
threshold for a number of blocks of its own. A site is flagged while any of its
bins is flagged. The site flags select the tight damping set (see `Damping`_),
and their changes are logged and raise the ``RESONANCE`` interrupt. A sweep
mode steps one bin across a range of words and reports the word with the
highest power.

Result rounds
~~~~~~~~~~~~~

The results of one block arrive as a round: bins 0 to ``NUM_BINS - 1`` on
consecutive cycles, each with the power word ``X``, the word ``W`` and the
``OK`` bit of that bin at every site, and in the cycle after the last bin the
wideband word and the block's valid bit of every site (see `Spectrum path`_). In this
section cycle ``r`` is the cycle of a bin result, cycle ``w`` is the cycle of
the wideband words of the round, and an edge is named by the cycle it ends.
The fault state of a site is the one the sense unit reports in the cycle
named. The settings are those of the detection region in force in the cycle
named, so a register write takes part from the cycle after its edge.

Averages
~~~~~~~~

An average is held as a signed 23-bit value ``A`` in units of 1/128 of a power
word LSB and reads as the power word ``floor(A / 128)``. With ``k`` the
``SHIFT`` setting, a new word ``X`` updates it to

``A + floor((128 * X - A) / 2**k)``

computed exactly, and a restart sets it to ``128 * X``. ``SHIFT`` 0 therefore
follows every word at once. Every average is 0 and stopped after reset.

A bin result is marked when its block is the first to run after an apply that
changed the bin's word or its ``ENABLE``, that is when the word or the
``ENABLE`` in force for the block differs from the one in force for the block
before it. The block that begins at the apply edge is that block, and the
block that ends at the apply edge is not. A commit, a sweep load and a sweep's
return to the committed word are all applies (see `Settings and apply`_), and
an apply that leaves a bin's word and ``ENABLE`` as they were does not mark its
results. Only the first round of the new settings is marked, whether or not
its block is valid.

A bin result is taken when its ``OK`` bit is set and its site is not in fault
in cycle ``r``. A taken result restarts the bin's average when the result is
marked, when the average is stopped or when ``W`` differs from the word of the
bin's last taken result, and otherwise updates it, with the ``SHIFT`` of cycle
``r``. The average then runs, and it changes at the edge of cycle ``r + 2``. A
marked result that is not taken stops the average at the edge of cycle
``r + 2``. Any other result that is not taken changes nothing. A stopped
average keeps its value, and ``RES_AVG`` reads it, until a taken result
restarts it. A bin's average thus starts afresh with the first taken result
after any apply that changed its word or ``ENABLE``, even when only invalid
blocks, or blocks of its site in fault, come between. Marks do not touch the
wideband average.

A site's wideband word is taken when its valid bit is set and the site is not
in fault in cycle ``w``. It restarts the wideband average when that is stopped
and updates it otherwise, with the ``SHIFT`` of cycle ``w``, at the edge of
cycle ``w + 2``. A wideband word whose valid bit is clear stops the wideband
average, so it restarts after reset, after an apply that changed ``R`` and
after a sensor fault. A valid word of a site in fault leaves the average as it
is.

Flags
~~~~~

Every bin has a flag and a persistence count ``C``, both 0 after reset. Once
the averages of a round are in place, the bins of every site are taken in
order, bin ``b`` at the edge of cycle ``w + 4 + b``, with the thresholds and
counts of cycle ``w``. The difference

``D = floor(A_bin / 128) - floor(A_wide / 128)``

is formed to 17 bits from the bin's average and the site's wideband average,
both after this round's updates. The bin is above the floor when its own
average word ``floor(A_bin / 128)`` is greater than ``FLOOR`` (``RES_FLOOR``).
With ``SET_LIMIT = max(SET_COUNT, 1)`` and
``CLEAR_LIMIT = max(CLEAR_COUNT, 1)``, the first of these rules that applies
decides:

1. The site was in fault in cycle ``w``. If the bin's result of the round was
   marked, its flag and ``C`` are cleared. Nothing else of the site changes in
   this round.
2. The bin is the swept bin of a sweep that was running in cycle ``w``. Its
   flag and ``C`` are cleared.
3. The site's wideband word of the round was valid and the bin's ``OK`` bit was
   clear, so the bin is disabled. Its flag and ``C`` are cleared and its
   average stops.
4. The bin's result of the round was taken. If it restarted the average, the
   flag and ``C`` are cleared first. Then, while the flag is clear, ``C``
   increments when ``D > SET_THRESH`` and the bin is above the floor, and is
   cleared otherwise, and when ``C`` reaches ``SET_LIMIT`` the flag sets and
   ``C`` is cleared. While the flag is set, ``C`` increments when
   ``D < CLEAR_THRESH`` or the bin is not above the floor, and is cleared
   otherwise, and when ``C`` reaches ``CLEAR_LIMIT`` the flag clears and ``C``
   is cleared.
5. The bin's result of the round was marked. Its flag and ``C`` are cleared.
6. Otherwise nothing changes.

Every marked bin therefore ends the round with its flag and ``C`` cleared,
except that a taken result of rule 4 can count once from zero, and set the
flag in that round when ``SET_LIMIT`` is 1. The clearing takes place at the
edge of cycle ``w + 4 + b`` of the first round of the new settings, and not at
the apply edge itself. When the block that begins at the apply edge ends at
the edge of cycle ``t``, that round has ``r = t + 24 + b`` and
``w = t + 24 + NUM_BINS``. The round of the block that ends at the apply edge ran
with the old word and ``ENABLE`` and is handled by the rules above as any
other round. Until the clearing edge ``RES_BIN_FLAGS`` and ``RES_AVG[16]``
read the old flag, and from the next cycle they read 0, or 1 when rule 4 set
the flag again. ``RES_AVG[15:0]``
reads the old average until the edge of cycle ``r + 2``, and from the next
cycle the restarted average, or the old value again when the average stopped.
Clearing a bin flag raises no event, log entry or interrupt of its own.

Both comparisons are strict, and the thresholds are signed power words. With
``CLEAR_THRESH`` below ``SET_THRESH`` the gap between them is the hysteresis.
The rules hold for any setting, including a clear threshold above the set
threshold.

The thresholds are relative to the wideband power, so on a quiet sensor a bin
can stand above a wideband power that is itself only quantization residue,
for example the remains of a tone that the decimator folds away. The floor
keeps such a bin from flagging and clears it once a resonance has died down.
Its reset value, 2,560 (30.1 dB), is the bin word of a tone of two calibrated
LSBs at the sensor input (amplitude 64 in ``x``). Writing 0x8000 leaves only
a power of 0 below the floor.

At the edge of cycle ``w + 4 + NUM_BINS`` each site flag takes the OR of its
bin flags. A site flag that rises there gives a one-cycle set event in cycle
``w + 5 + NUM_BINS``, and one that falls gives a clear event in that cycle.
Bins that set and clear in one round give no event when the OR is unchanged.
A set event sets the ``RESONANCE`` interrupt status and is logged as
``EVENT_RES_SET`` with the site as its index, and a clear event is logged as
``EVENT_RES_CLEAR`` and sets no interrupt status. While a site is in fault its
bin flags, counts and site flag hold, except that a marked bin's flag and
``C`` clear (rule 1). The site flag then takes the OR at the edge of cycle
``w + 4 + NUM_BINS`` as in any round, so a site whose last flagged bin was
marked gives a clear event in cycle ``w + 5 + NUM_BINS``, in fault or not, and
the damping unit sees the site flag fall as after any clear event.

The averages of a round are all written by the edge of cycle ``w + 1`` (the
wideband average by ``w + 2``), and nothing moves them until cycle ``r + 2`` of
the next round, so a snapshot taken after a set event holds the averages of
the round that raised it.

Sweep
~~~~~

A sweep takes over bin ``SWEEP_CTRL.BIN`` of site ``SWEEP_CTRL.SITE``. With
``D = max(DWELL, 1)`` and ``K = max(SWEEP_COUNT, 1)``, it runs the words
``SWEEP_START + j * SWEEP_STEP`` (modulo 2**24) for ``j`` from 0 to ``K - 1``,
each for ``D`` blocks, and keeps the highest power seen.

Writing 1 to ``SWEEP_CMD.START`` while no sweep runs starts a sweep at the edge
of the write, and ``SWEEP_CMD`` reads 1 from that edge until the sweep ends.
Let ``B(0)`` be the first block boundary edge at or after the start edge and
``B(n)`` the ``n``-th boundary after it. The load of word ``j`` is issued in
the second cycle after edge ``B(j * D)``, so word ``j`` takes effect at edge
``B(j * D + 1)`` with a new settings tag (see `Settings and apply`_) and runs
the blocks that end at ``B(j * D + 2)`` to ``B(j * D + D + 1)``. The sweep
counts the results of the ``K * D`` blocks that end at ``B(2)`` to
``B(K * D + 1)``.

The peak is set to word ``SWEEP_START`` with power -32,768 at the start edge.
A counted result of the swept bin whose ``OK`` bit is set and whose power is
greater than the peak's replaces the peak with its power and the word it
carries, at the edge of cycle ``r + 1``. Of equal powers the first is kept, and
with no such result the peak stays as it was set.

The sweep ends at the edge of cycle ``w`` of the round of the block that ends at
``B(K * D + 1)``. The done event is a one-cycle pulse in cycle ``w + 1``, and
``SWEEP_CMD`` reads 0 from cycle ``w + 2``. The done event sets the
``SWEEP_DONE`` interrupt status and is logged as ``EVENT_SWEEP_DONE`` with
the swept site as index and the peak power as data. ``SWEEP_PEAK_WORD`` and
``SWEEP_PEAK_POWER`` hold the peak until the next start.

While a sweep runs, the swept bin raises no flag (rule 2), its average
restarts at every step because its word changes and its results are marked,
and a write to
``SWEEP_CTRL``, ``SWEEP_START``, ``SWEEP_STEP`` or ``SWEEP_COUNT`` completes
with ``PSLVERR`` and changes nothing. After the end the bin returns to its
committed word as `Settings and apply`_ describes. That return marks the
first round of the committed word when the word differs from the last sweep
word, so the bin's average restarts and its flag starts from clear. Marks play
no part in the sweep itself: a marked result counts toward the peak as any
other. Enable the bin you sweep in
its ``BIN_WORD``, because results with the ``OK`` bit clear do not count. A
reset ends a sweep with no done event.

Requests that meet
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - ``SWEEP_CMD.START`` written while a sweep runs
     - No effect and no error. The running sweep goes on.
   * - ``SWEEP_CMD.START`` written at a boundary edge
     - That boundary is ``B(0)``.
   * - A threshold or count written at the edge of cycle ``w`` or later in a
       round
     - The round uses the values of cycle ``w``, and the new values apply from
       the next round.
   * - ``SHIFT`` written between a bin's result and the round's end
     - Each average uses the value of its own result's cycle (``r`` or ``w``).
   * - A fault that starts after a block ends and before its round
     - The site's results arriving in fault are not taken, and rule 1 applies
       if the fault holds in cycle ``w``.
   * - A commit that changes the swept bin's word during a sweep
     - The bin keeps the sweep word. The committed word is used after the
       sweep. The word in force does not change, so the commit does not mark
       the bin unless it changes its ``ENABLE``.
   * - A block length change or an invalid block during a sweep
     - The steps still count blocks. Invalid results do not count.
   * - A bin's word or ``ENABLE`` changes while its flag is set
     - The first round of the new settings is marked and clears the flag
       (rules 1 to 5), which gives a clear event for the site when no other
       bin of the site is flagged.
   * - A bin disabled by one apply and enabled again by the next, with only
       invalid blocks, or blocks in fault, between them
     - Both applies mark the bin. The first round after the second apply
       clears its flag and ``C`` and stops its average (or restarts it when
       its result is taken), so the bin starts afresh. The average does not
       carry over from before the first apply.
   * - A commit that changes neither the word nor the ``ENABLE`` of a bin
     - The bin is not marked. Its average and flag go on.
   * - A write to ``SWEEP_CTRL``, ``SWEEP_START``, ``SWEEP_STEP`` or
       ``SWEEP_COUNT`` as a sweep ends
     - The write completes with ``PSLVERR`` when ``SWEEP_CMD`` reads 1 in its
       setup cycle. The first write accepted is therefore one set up in cycle
       ``w + 2`` of the round that ends the sweep, which completes at the edge
       of cycle ``w + 3``.

Damping
-------

Every core has two token buckets in current units, a main bucket and a peak
bucket. Each cycle's current estimate of the core (see `Telemetry`_) is taken
from both. A core whose buckets cannot cover its current asks for a throttle
pulse of level 1, and the pulse is started after a pseudo-random delay and
lasts a pseudo-random length, so that the pulses of different cores do not
line up. The buckets measure the core's current against the envelope
``min(M + p * t, b + r * t)`` over any ``t`` cycles, the token bucket with
peak rate of "Quality-of-service in packet networks: basic mechanisms and
directions", section 2.1.

Parameter sets
~~~~~~~~~~~~~~

Every domain has two sets, normal (0) and tight (1), each with a main rate
``r`` and depth ``b`` and a peak rate ``p`` and depth ``M``. Rates are 10-bit
and depths 20-bit unsigned integers in current units. A domain is tight while
any site whose ``SITE_MASK`` has the domain's bit set has its resonance flag
set, and it then uses its tight set. Damping is enabled per domain in
``DAMP_CTRL``.

Bucket update
~~~~~~~~~~~~~

Let ``i`` be the current estimate of a core formed at edge ``n``. Its buckets
are updated with it at edge ``n + 2``, using the set, the enable and the
tight state as they are in the cycle before edge ``n + 1``. A damping register
write that completes at edge ``w`` therefore applies to the estimates formed
at edge ``w`` and later. The tight state is registered from the site flags
and masks, so a site flag that changes at edge ``w``, or a ``SITE_MASK`` write
that completes at edge ``w``, applies to the estimates formed at edge
``w + 1`` and later. ``DAMP_TIGHT`` reads that registered state.

Each bucket holds a 20-bit credit ``c``, 0 after reset. At every update of a
bucket with rate ``rho`` and depth ``beta``, computed exactly:

1. If the core's domain is disabled, ``c`` becomes ``beta`` and the bucket
   covers ``i``.
2. Otherwise let ``f = min(c + rho, beta)``. If ``f >= i``, the bucket covers
   ``i`` and ``c`` becomes ``f - i``. If ``f < i``, it does not cover ``i`` and
   ``c`` becomes 0.

The main bucket uses ``r`` and ``b`` and the peak bucket ``p`` and ``M``.
The core asks for a pulse at the update edge when either bucket does not
cover ``i``. After every update each credit is at most the depth that update
used, so a bucket never exceeds its depth. When a depth is lowered, or the
domain changes set, the credit is kept and the next update brings it within
the new depth.

Pulses
~~~~~~

Every core has a pulse generator and a 16-bit LFSR ``v``. The LFSR of core
``c`` is ``0xACE1 XOR (257 * c)`` after reset, and a step replaces ``v`` with
``(v >> 1) | (t << 15)``, where ``t`` is bit 0 of ``v ^ (v >> 2) ^ (v >> 3) ^
(v >> 5)`` (polynomial ``x**16 + x**14 + x**13 + x**11 + 1``, period
65,535).

A generator is idle after reset. A request at an edge ``e`` at which the
generator is idle arms it. From the LFSR value before the step and ``DAMP_PULSE`` as it is in
the cycle before edge ``e``, the delay is ``d = v[7:0] AND DELAY_SPREAD`` and
the length is ``L = LENGTH + (v[15:8] AND LENGTH_SPREAD)``, and the LFSR steps
at edge ``e``. If ``L`` is 0 the
generator stays idle. Otherwise ``o_damp_pulse`` of the core is high in the
``L`` cycles that follow edges ``e + d`` to ``e + d + L - 1``, and the
generator is idle again from edge ``e + d + L + 1`` on. A request at any
other edge is ignored and does not step the LFSR. ``o_core_throttle`` of the
core is then at least 1 after edges ``e + d + 1`` to ``e + d + L``, as given
in `Throttle and stretch`_.

Requests that meet
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - A set register written while its domain uses that set
     - The estimates formed at the write edge and later use the new value.
   * - A depth lowered below the credit, or a change between the sets
     - The credit is kept, and the next update leaves it at most the new
       depth.
   * - A request while the core's generator is armed or pulsing
     - Ignored. The LFSR does not step.
   * - Both buckets fail to cover in one update
     - One request.
   * - Damping disabled while a pulse is armed or running
     - The pulse runs as armed. The buckets are full from the next update.
   * - ``DAMP_PULSE`` written while a pulse is armed or running
     - The pulse keeps its delay and length.

Telemetry
---------

The telemetry unit estimates every core's current each cycle from its
activity counts, closes the energy of each control period, keeps the package
energy and three running averages, and watches the domain temperatures and
the thermal trip pin. In this section ``s`` is the rising edge that ends a
period strobe cycle, and ``s + k`` is the ``k``-th edge after it.

Current estimate
~~~~~~~~~~~~~~~~

Core ``c`` reports in every cycle a 2-bit count ``n_k`` for each activity
class ``k`` from 0 to 3 (bits [2k+1:2k] of the core's byte of
``i_core_events``). With the active 4-bit class weights ``WEIGHT_k`` of
``TELEM_WEIGHT``, its current estimate is

``I_c = n_0 * WEIGHT_0 + n_1 * WEIGHT_1 + n_2 * WEIGHT_2 + n_3 * WEIGHT_3``

which lies between 0 and 180 and is exact. The counts sampled at edge ``n``
give the estimate held from edge ``n`` to edge ``n + 1``, computed with the
weights in force in the cycle before edge ``n``. The estimate is 0 after
reset. The damping unit takes the same estimate.

Period energy
~~~~~~~~~~~~~

The raw energy ``A_d`` of domain ``d`` in a period is the sum of ``I_c`` over
its cores and over the counts sampled in the 4,000 cycles from cycle
``S - 4001`` to cycle ``S - 2``, where ``S`` is the strobe cycle that closes
the period. Counts of cycles before cycle 0 count as 0. ``A_d`` is at most
8 x 180 x 4,000 and never saturates. An empty domain has ``A_d = 0``.

Each domain's raw energy is scaled once per period by ``ENERGY_SCALE`` of the
VF table at the domain's target level, both taken in the strobe cycle ``S``
(before any apply at edge ``s``):

``Q_d = floor(A_d * ENERGY_SCALE[target_d] / 4096)``

The period energy is ``E = Q_0 + ... + Q_7`` (below 2**30) and the period
current is ``J = floor((A_0 + ... + A_7) / 16)``. Both carry 8 fraction bits
relative to a per-cycle mean, so ``E / 256`` is the period's power in power
units when ``ENERGY_SCALE`` is 256 times the power of one current unit, and
``J / 256`` is the package current summed over the period and divided by
4,096. The 64-bit package energy ``ENERGY`` adds ``E`` once per period and
wraps modulo 2**64.

Running averages
~~~~~~~~~~~~~~~~

Three averages follow one input each: the short-window power and the
long-window power follow ``E``, and the current average follows ``J``. Each
has its own window setting ``w`` from 0 to 31 in ``TELEM_WINDOW``. Setting
``w`` stands for the window ``T_w = 1 ms * 64000**(w / 31)``, from 1 ms to
64 s, and for the coefficient ``a_w = 1 - exp(-10 us / T_w)`` per period,
held as a 16-bit mantissa ``C_w`` and a shift ``s_w``:
``a_w = C_w / 2**(16 + s_w)``, where ``s_w`` is the integer that puts
``a_w * 2**(16 + s_w)`` in [32768, 65536) and ``C_w`` is that product rounded
to the nearest integer. The table below lists every entry, and the RTL uses
exactly these values.

Each average keeps a 46-bit state ``Y`` with 16 fraction bits, 0 after reset.
Once per period, with ``X`` its input,

``D = X * 65536 - Y`` and ``DELTA = floor(|D| * C_w / 2**(16 + s_w))``

and ``Y`` becomes ``Y + DELTA`` when ``D >= 0`` and ``Y - DELTA`` otherwise,
so ``Y`` never passes its input. The average read out is
``floor(Y / 65536)``, 32 bits. The step uses the window setting in force
after the apply at edge ``s``.

.. list-table::
   :header-rows: 1

   * - ``w``
     - ``T_w`` (ms)
     - ``C_w``
     - ``s_w``
   * - 0
     - 1.000
     - 41734
     - 6
   * - 1
     - 1.429
     - 58497
     - 7
   * - 2
     - 2.042
     - 40978
     - 7
   * - 3
     - 2.918
     - 57393
     - 8
   * - 4
     - 4.170
     - 40183
     - 8
   * - 5
     - 5.959
     - 56259
     - 9
   * - 6
     - 8.516
     - 39379
     - 9
   * - 7
     - 12.17
     - 55123
     - 10
   * - 8
     - 17.39
     - 38579
     - 10
   * - 9
     - 24.85
     - 53998
     - 11
   * - 10
     - 35.51
     - 37789
     - 11
   * - 11
     - 50.75
     - 52891
     - 12
   * - 12
     - 72.52
     - 37013
     - 12
   * - 13
     - 103.6
     - 51803
     - 13
   * - 14
     - 148.1
     - 36251
     - 13
   * - 15
     - 211.6
     - 50736
     - 14
   * - 16
     - 302.4
     - 35505
     - 14
   * - 17
     - 432.2
     - 49691
     - 15
   * - 18
     - 617.6
     - 34773
     - 15
   * - 19
     - 882.5
     - 48667
     - 16
   * - 20
     - 1,261
     - 34056
     - 16
   * - 21
     - 1,802
     - 47664
     - 17
   * - 22
     - 2,575
     - 33354
     - 17
   * - 23
     - 3,680
     - 46681
     - 18
   * - 24
     - 5,259
     - 65333
     - 19
   * - 25
     - 7,515
     - 45719
     - 19
   * - 26
     - 10,740
     - 63987
     - 20
   * - 27
     - 15,347
     - 44777
     - 20
   * - 28
     - 21,931
     - 62668
     - 21
   * - 29
     - 31,340
     - 43854
     - 21
   * - 30
     - 44,786
     - 61376
     - 22
   * - 31
     - 64,000
     - 42950
     - 22

Period results
~~~~~~~~~~~~~~

The domain raw energies, ``E``, ``J``, ``ENERGY``, the three averages and
``TELEM_PERIODS`` change together at edge ``s + 40``, and ``o_done`` is high
in the cycle that follows it. All are 0 after reset.

Temperature and trip
~~~~~~~~~~~~~~~~~~~~

Every domain whose bit is set in ``THERM_CTRL.ENABLE`` has a hot flag. The
flag sets when the domain's temperature ``t`` is at least ``TRIP_TEMP`` and
clears when ``t + HYST < TRIP_TEMP``, computed to 11 bits, so with ``HYST``
at or above ``TRIP_TEMP`` it never clears. The temperatures sampled at edge
``n`` update the flags at edge ``n``. A domain whose enable bit is clear has
its flag at 0.

The trip ``o_trip`` is set after edge ``n`` when any hot flag is set after
edge ``n`` or the synchronized trip pin is high in the cycle before edge
``n``. ``THERM_STATUS`` therefore shows a trip from the pin in the same cycle
as ``THERMAL.TRIP``, the third cycle after the pin changes. The pin always
counts, whatever ``THERM_CTRL`` holds. A thermal event (``o_therm_event``) is high in
the cycle that follows any edge at which the trip or a hot flag changes, so a
hot flag that changes alone also raises one. The event sets the ``THERMAL``
interrupt status at the edge that ends it, and is logged as an
``EVENT_THERMAL`` entry with index 0 and data bits [7:0] the hot flags and
bit 8 the trip, as they are after the change.

Requests that meet
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - New weights applied at edge ``s``
     - The estimate taken at edge ``s`` uses the old weights, and estimates
       from edge ``s + 1`` on use the new ones.
   * - New window settings applied at edge ``s``
     - The step of the period closed at ``s`` uses them.
   * - ``ENERGY_LO`` read whose first access cycle ends at edge ``s + 40``
     - It returns the old low word and copies the old high word.
   * - ``ENERGY_HI`` read with no ``ENERGY_LO`` read before it
     - It returns the last copy, 0 after reset.
   * - A temperature crossing and a pin change at the same edge
     - One thermal event carries both.
   * - ``THERM_CTRL`` or ``THERM_LIMIT`` written
     - The flags use the new values from the edge after the write.

Power and current capping
-------------------------

The capping unit runs three PI limiters once per period and sets the package
budget ``BG`` that the allocation pass divides. Limiter 0 holds the
short-window power to ``LIMIT_0``, limiter 1 the long-window power to
``LIMIT_1`` and limiter 2 the current average to ``LIMIT_2``. Edges are
counted from the strobe edge ``s`` as in `Telemetry`_.

Limiter step
~~~~~~~~~~~~

A step starts in the cycle ``o_done`` of the telemetry unit is high and takes
that cycle's averages and active settings. Limiter ``j`` compares its average
``V_j`` (``POWER_SHORT``, ``POWER_LONG`` or ``CURRENT_AVG``) with its limit:

``e_j = LIMIT_j * 256 - V_j``, saturated to [-(2**24 - 1), 2**24 - 1]

so the error carries 8 fraction bits. ``KP`` is unsigned with 8 fraction bits
(0x100 is 1.0), ``KI`` is an unsigned integer and ``KI_SHIFT`` a shift from 0
to 31. The integrator ``I_j`` is unsigned, 46 bits with 24 fraction bits. With
``P_j = |e_j| * KP_j`` and ``K_j = floor(|e_j| * KI_j / 2**KI_SHIFT_j)``:

- ``I'_j = I_j + K_j`` and ``v_j = I'_j + 256 * P_j`` when ``e_j >= 0``;
- ``I'_j = I_j - K_j`` and ``v_j = I'_j - 256 * P_j`` when ``e_j < 0``;
- the limiter output is ``u_j = floor(v_j / 2**24)`` saturated to 0 and
  2**22 - 1.

So the proportional gain is ``KP / 256`` and the integral gain per period is
``KI / 2**(16 + KI_SHIFT)``, both in power units of budget per power unit of
error (per current unit for limiter 2). All three outputs change together at
edge ``s + 73``, and the unit's own ``o_done`` is high in the cycle after. Every
output is 2**22 - 1 and every integrator 0 after reset.

Budget
~~~~~~

The budget is formed in every cycle from registered values only: the limiter
outputs, the ``ENABLE`` bits and ``EMERGENCY`` of the capping region, the
active ``BUDGET_CEIL`` (the ceiling ``C``) and the trip ``o_trip``.

- While the trip is set, the budget is ``min(EMERGENCY, C)``.
- Otherwise it is the lowest of ``C`` and the outputs of the enabled
  limiters, except that a limiter takes no part in the cycle after the edge
  that applies its ``ENABLE`` (see `Enabling a limiter`_).

The binding input names what sets the budget: 4 for the trip, 0 for the
ceiling when no enabled output is below ``C``, or else the lowest-numbered
enabled limiter whose output equals the budget (1 for limiter 0, 2 for
limiter 1, 3 for limiter 2). While sharing is enabled the budget is the
lower of this one and the share ``S``, and the binding input is 5 when
``S`` is below it (see `Member`_). With every limiter disabled, which is the reset
state, the budget is ``BUDGET_CEIL``. A ceiling or an ``EMERGENCY`` applied at
edge ``s``, and a trip that is set after edge ``s``, are therefore used by the
allocation pass that starts in the next cycle. A new limiter output, from edge
``s + 73``, is used by the pass of the following period.

``CAP_STATUS`` shows the budget and binding input of the cycle the read
samples. The binding input can change after any edge ``n`` at which one of
its registered inputs changes. ``o_binding`` then takes the new value at edge
``n + 1``, and a limit event (``o_limit_event``) is high in the cycle that
follows edge ``n + 1``. The event sets the ``LIMIT`` interrupt status at the
edge that ends it, and is logged as an ``EVENT_LIMIT`` entry with index 0 and
the new binding input as its data. The first limiter step after reset is at
edge ``s + 73`` of the first strobe.

Anti-windup
~~~~~~~~~~~

At edge ``s + 74`` every integrator is rewritten from the budget, the binding
input, ``C`` and the trip of the cycle before that edge:

- the integrator of the enabled limiter that is binding, with the trip clear,
  becomes ``I'_j`` clamped to 0 and ``C * 2**24``;
- every other integrator, including those of disabled limiters and all of
  them while the trip is set, becomes the budget times 2**24.

A limiter that does not set the budget therefore does not wind up, and it
takes over from the present budget with no jump. While the trip holds the
emergency level every integrator restarts from that level, and the limiters
resume from it when the trip clears. A read of ``CAP_INTEGRAL`` that samples
the cycle between edges ``s + 73`` and ``s + 74`` returns a value that is not
specified.

Enabling a limiter
~~~~~~~~~~~~~~~~~~

A limiter that you enable takes over from the ceiling with no jump. Settings
are applied only at strobe edges, so an ``ENABLE`` bit changes from 0 to 1 at
a strobe edge ``s``. At edge ``s + 1`` the output of that limiter becomes
``C`` and its integrator ``C * 2**24``, where ``C`` is the ceiling in force
after the apply at edge ``s``, including a ceiling applied at that edge.

In the cycle between edges ``s`` and ``s + 1`` the limiter takes no part in
the budget or the binding input. Because an output equal to ``C`` never
lowers the budget and is never binding, that cycle has the budget and binding
input that the limiter would give with its new output. The allocation pass
that starts in that cycle therefore never sees the output that the limiter
formed while it was disabled, and enabling a limiter raises no limit event by
itself. A read of ``CAP_OUTPUT`` or ``CAP_INTEGRAL`` that samples that cycle
returns the old value.

The step of the same period starts at edge ``s + 41`` from ``C * 2**24``, and
at edge ``s + 74`` the integrator is rewritten by the anti-windup rule, so it
takes the budget unless the limiter is binding then. The restart at edge
``s + 1`` comes after the rewrite of the last period and before the step of
this one, so it never meets the use of an integrator or its rewrite. An
``ENABLE`` that stays 1 or goes to 0 changes no output or integrator, and a
limiter that is disabled leaves the budget at edge ``s``.

Every limiter is disabled after reset, so no limiter ever starts from the
reset values of the integrators and outputs.

Recommended gains
~~~~~~~~~~~~~~~~~

Use ``KP = 0x400`` (4.0) and an integral gain of ``6.25 * a_w`` per period,
where ``w`` is the window setting of the limiter's average, that is
``KI = round(C_w * 25 / 32)`` and ``KI_SHIFT = s_w - 3``. When the power
reported for a period follows the budget with a gain of 1, this places both
poles of the loop at ``2.5 * a_w``, which is critically damped. Note that a
limiter that does not bind holds its integrator at the budget, so after a
load step the budget must first come down from the ceiling to the power the
load draws before the average turns. A larger ``KP`` shortens that time, and
a ceiling set near the package's highest demand shortens it too. The reset
values follow this rule for the reset window settings.

Requests that meet
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - Ceiling, ``EMERGENCY`` or an ``ENABLE`` bit applied at edge ``s``
     - The pass that starts in the next cycle uses the new budget.
   * - ``ENABLE`` set and the ceiling changed, both applied at edge ``s``
     - The limiter restarts at edge ``s + 1`` from the new ceiling, and the
       pass that starts in the next cycle uses the budget formed with the new
       ceiling.
   * - ``ENABLE`` set at edge ``s`` while another limiter is binding
     - The other limiter stays binding. The new limiter restarts from ``C``
       at edge ``s + 1``, steps from ``C`` at edge ``s + 73``, and at edge
       ``s + 74`` its integrator follows the anti-windup rule.
   * - Limit or gain applied at edge ``s``
     - The step of that period (outputs at ``s + 73``) uses it.
   * - Trip set or cleared at edge ``s + 73``
     - The budget and binding input follow the trip from that edge, and the
       integrators at ``s + 74`` follow the rule for the trip as it is then.
   * - ``EMERGENCY`` above the ceiling
     - The budget under a trip is the ceiling.
   * - Two enabled outputs equal and lowest
     - The lower-numbered limiter is binding.
   * - An enabled output equal to ``C``
     - The ceiling is binding.

Power allocation
----------------

Inputs of a pass
~~~~~~~~~~~~~~~~

A pass runs once per control period and starts in the cycle after the period
strobe, when it samples ``i_core_req_level`` and ``i_core_boost_req``. It uses
the budget ``BG`` of the capping unit in that cycle (see `Budget`_), the
active loop-group settings and the active VF table, all as they are after the
apply at the strobe edge.

The requested level of a domain is the highest requested level of its cores.
Every core's demand ``d`` is ``POWER`` of its domain's requested level from
the VF table. Its minimum in force is ``m = min(CORE_MIN, d)`` and its weight
``w`` is ``CORE_WEIGHT``. Let ``M`` be the sum of ``m`` over all cores.

Water fill
~~~~~~~~~~

When ``BG >= M``, the pass finds the largest ``lambda`` on the grid of
multiples of 1/256 from 0 to 65,535 + 255/256 for which

``sum over cores of min(d - m, lambda * w) <= BG - M``

evaluated exactly, with fractions kept. Each core is granted
``g = m + floor(min(d - m, lambda * w))``. A core with weight 0 is granted its
minimum.

When ``BG < M``, the minimums are scaled. The pass finds the largest ``s`` on
the grid of multiples of 1/65,536 from 0 to 65,535/65,536 for which
``sum of s * m <= BG``, evaluated exactly, and grants ``g = floor(s * m)``.
``ALLOC_STATUS.SCALED`` reads 1 after such a pass.

In both cases no core is granted more than its share of the exact fluid
allocation, and the grants sum to at most ``BG``.

Boost
~~~~~

After the fill, the remaining budget admits boost requests. The cores are
visited once each, starting with core ``p mod NUM_CORES``, where ``p`` is the
number of passes completed since reset, and going upwards with wrap-around.
A visited core with its boost request set is admitted when the running sum of
grants plus ``BOOST_QUANTUM`` is at most ``BG``. An admitted core's grant and
the running sum both increase by ``BOOST_QUANTUM``, and its
``o_core_boost_ack`` is high for the next period. A grant that a boost
would take above 65,535 reads 65,535 at ``o_core_grant`` and in
``CORE_GRANT``, while the running sum, ``GRANT_SUM`` and the domain sums keep
the full value.

Targets
~~~~~~~

The granted sum of a domain is the sum of its cores' grants, boosts included.
The target level of a domain with cores is the highest level ``l`` at or below
its requested level for which ``POWER[l]`` times its number of cores is at most
its granted sum, or 0 when none fits. An empty domain has target 0, takes no
part in the pass, and its sequencer never issues a command.

Results
~~~~~~~

``o_core_grant``, ``o_core_boost_ack``, the target levels and the allocation
status registers change together at one edge, at most 1,000 cycles after the
period strobe, and hold until the next pass ends. The ``PERIOD`` interrupt
status is set at the following edge. All are 0 after reset.

DVFS sequencing
---------------

Command ports
~~~~~~~~~~~~~

Each domain has a regulator port (VID codes) and a clock-generator port (ratio
codes) of the same form. A command transfers at a rising edge where valid and
ready are both high. Once valid is high, the valid bit and the code stay
unchanged until the transfer, so a command is never withdrawn except by reset.
A domain has at most one command outstanding over both ports, from the cycle
its valid rises to its completion.

The responder answers every accepted command exactly once, in order, with a
one-cycle ``rsp_valid`` at a later edge than the transfer. The response
carries the code in force when it is given, and ``rsp_error`` is set when the
command failed.

Each port counts the answers it is owed, which are its accepted commands not
yet answered, including commands that failed or timed out. The count rises at
every transfer and falls at every response, and it is 0 after reset. A
response is taken at its edge as follows:

- With more than one answer owed, the response belongs to an older command. It
  is discarded and counted in ``DVFS_STRAY``, whatever its code and error bit.
- With exactly one answer owed and a command of that port awaiting it, a
  response with ``rsp_error`` set fails the command, and a response with
  ``rsp_error`` clear and a code equal to the commanded code completes it.
- Any other response is discarded and counted in ``DVFS_STRAY``. This
  includes a late answer to a command that timed out when nothing newer was
  accepted, a response with no answer owed, and every response to an empty
  domain.

A late answer can therefore never complete a newer command, however many are
queued at the responder. A port that owes 15 answers issues no command until
one arrives. The counts are cleared by reset, so a responder must not still
owe answers to commands accepted before a block reset when the sequencers are
enabled. Reset the regulators and clock generators with the block, or let
them answer before you enable the sequencers.

Present codes
~~~~~~~~~~~~~

Every sequencer keeps the acknowledged VID and ratio, each with a known bit.
A completed voltage command sets the VID to the commanded code and sets its
known bit, and likewise for frequency. Both known bits are clear after reset,
while the sequencers are disabled, and after a fault is cleared.

Decisions
~~~~~~~~~

A sequencer is running when ``DVFS_CTRL.ENABLE`` is 1, no VF-table commit is
pending, its domain is not empty and it is not in fault. A running sequencer
with no command outstanding compares its codes with its target level ``T``
(VID ``TV`` and ratio ``TR`` from the active VF table, with ``R0`` the ratio of
level 0), and issues the first command that applies:

1. Ratio unknown: a frequency command to ``R0``.
2. VID unknown: a voltage command to ``TV``.
3. ``TR`` above the ratio: a frequency command to ``TR`` when the VID and the
   domain's held VID (see `Held VID`_) are both at least ``TV``. With the VID
   at least ``TV`` and the held VID below it, no command is issued and the
   sequencer waits. With the VID below ``TV``, a voltage command to ``TV``.
4. ``TR`` below the ratio: a frequency command to ``TR``.
5. ``TR`` equal to the ratio and the VID not ``TV``: a voltage command to
   ``TV``.

Voltage therefore rises before frequency and falls only after frequency.
Voltage commands depend on the acknowledged VID alone, never on the held
VID. A
target that changes during a command is taken at the next decision. A command
is issued within four cycles after the conditions for it hold and its port's
valid is low. After a fault is cleared, or when the sequencers are enabled,
a sequencer thus resynchronizes with a frequency command to level 0, which
every voltage the regulator produces supports, then a voltage command to its
target, then a frequency command to its target.

Faults
~~~~~~

A domain enters fault when its command times out or is answered with an
error. With ``DVFS_ACCEPT_TIMEOUT`` at ``T``, the accept times out at the edge
that ends the ``T``-th cycle in which the command's valid is high and ready is
low. With ``DVFS_RESPONSE_TIMEOUT`` at ``T``, a command that transfers at edge
``t`` times out at edge ``t + T`` unless its answer comes at that edge or
earlier. A timeout of 0 never expires. An error fails the command at the edge
of its response. In fault the codes are held, no command
is issued, ``DVFS_FAULT`` bit ``d`` is set, the ``DVFS_FAULT`` interrupt status
is set and ``DOMAIN_STATE.CAUSE`` records the cause. A command whose accept
timed out stays outstanding, with its valid high, until it transfers. Its
answer is then discarded as stray. Writing 1 to ``DVFS_FAULT`` bit ``d`` clears the fault,
clears both known bits and lets the domain resynchronize as soon as its ports
are free.

``CAUSE`` keeps the cause of the fault that set ``DVFS_FAULT`` bit ``d``, the
interrupt status and the log event until the fault is cleared, and it reads 0
from the edge of the clear. A domain in fault awaits no answer and has no
accept timeout left to expire, so no second fault condition can arise before
the clear. A response that reaches a domain in fault, with or without
``rsp_error``, is stray, and it changes neither the fault nor ``CAUSE`` and
raises no event or interrupt.

Enable and disable
~~~~~~~~~~~~~~~~~~

When ``ENABLE`` is cleared, no new command is issued. A command outstanding
finishes, fails or times out as usual, and the domain's known bits clear at
the edge at which it does. A domain with nothing outstanding clears them at
the first edge after the write of ``ENABLE`` 0, so they still read 1, and
the nominal VID keeps its value, in the cycle that follows the write.
The sequencers are disabled when ``ENABLE`` is 0 and no domain has a command
outstanding, which ``DVFS_STATUS.ACTIVE`` reads as 0. Writes to the VF table
and to ``VF_COMMIT`` complete with ``PSLVERR`` unless the sequencers are
disabled.

Nominal voltage
~~~~~~~~~~~~~~~

Each sequencer holds the nominal VID of its domain for the droop reference.
It is ``DVFS_BOOT_VID`` while the VID is unknown, the lower of the
acknowledged and commanded VID from the cycle a voltage command is issued
until it completes, and the acknowledged VID otherwise. After a voltage command
fails it keeps the lower value until the fault is cleared. It is a stored
value, so a table change never moves it. The first rule wins over the
others: when a command still outstanding after a write of ``ENABLE`` 0
fails, the known bits clear at that edge and the nominal VID is
``DVFS_BOOT_VID`` from it on.

The frequency-voltage invariant
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A VID ``v`` supports a ratio ``r`` when some level ``l`` of the active VF table
has ``VID[l] <= v`` and ``RATIO[l] >= r``, or ``r <= RATIO[0]``. With a
regulator that produces no VID below ``VID[0]``, and responders that change
their output only on an accepted command, the rules above keep every domain's
frequency supported by its voltage in every cycle from the completion of the
domain's first frequency command after a VF-table commit. A table committed
while the sequencers are disabled can leave a domain at a VID and ratio that
the new table does not support, and that pair holds until the domain's
resynchronizing frequency command to ``R0`` completes after the next enable.

Per-core LDO control
--------------------

Every core has an integrated LDO between its domain rail and the core. The
rail stays as the DVFS sequencer of the domain sets it, and each core can run
below the rail by its own trim, the margin in VID codes by which the core is
known to meet the domain's VF table at a lower voltage. The LDO unit places
every core either in bypass, where the LDO's switches are fully on and the
core sits at the rail, or in regulation at a setpoint below the rail. It also
tells each sequencer which VID the cores of its domain are known to hold, and
the sequencer raises the frequency only when they hold the target's VID.

``LDO_CTRL.ENABLE`` is 0 after reset. Every core is then in bypass and every
held VID reads 255, so the sequencers never wait on the LDOs, while
``o_ldo_vid`` still presents each core's setpoint. When software clears
``ENABLE`` later, every lane is in bypass from the edge after the write, and
the held VIDs return to 255 once each bypass has lasted ``LDO_SWITCH`` cycles
(see `Held VID`_).

With LDO control off and every ``i_ldo_fault`` pin low, the block behaves as
release 1.0 at every port and register outside the LDO ones, except that
``BUILD`` reads a later release and bit 11 of ``IRQ_ENABLE`` can be written. The
fault pins are watched even with LDO control off. A fault then sets its
``LDO_FAULT`` bit and ``IRQ_STATUS.LDO_FAULT`` and logs an event as described
in `LDO faults`_. It stalls the core only if the lane's bypass has not yet
lasted ``LDO_SWITCH`` cycles at its fault edge (rule 6 of `Lane rules`_), so
with LDO control never enabled no fault stalls a core.

Ports and settings
~~~~~~~~~~~~~~~~~~

Each core ``c`` has three ports. ``o_ldo_regulate`` is high while the LDO
regulates and low in bypass. ``o_ldo_vid`` is the setpoint, in the same VID
code and step as the regulator's, and it is presented in bypass too.
``i_ldo_fault`` reports a loss of regulation or an overcurrent. It is
asynchronous, with the minimum high time of `Clock and reset`_, and passes
through a two-flop synchronizer, so the synchronized value ``Y`` seen at an
edge is the pin as sampled two edges earlier. A sample taken at a reset edge
counts as 0, so a pin that is high through reset gives its fault edge at the
edge that ends cycle 2.

The LDO settings are the global enable, ``LDO_HEADROOM`` (``HR``),
``LDO_SWITCH`` (``SW``, cycles), ``LDO_VID_MIN`` (``F``),
``LDO_CTRL.DROOP_LEVEL`` (``DL``), and per core ``LDO_CORE.ENABLE`` and
``LDO_CORE.TRIM`` (``T``). They are not shadowed. A write changes its
setting at the edge that completes it, and the lanes use the new value from
the next edge on. No setting needs a commit, because a change either lowers
a core's voltage or raises it through bypass.

Set ``SW`` to at least the switch time of the LDO, which is the number of
cycles it takes to bring the core to the rail once bypass starts. Set ``HR``
to the LDO's dropout plus the depth that a first droop reaches before the
bypass of edge 5 takes effect.

Lane rules
~~~~~~~~~~

Each core has a lane with the following state, all set by reset as shown:
the regulate bit ``R`` (``o_ldo_regulate``, 0), the presented setpoint ``V``
(``o_ldo_vid``, 0), the bypass count ``B`` (255), the held nominal VID ``H``
(255), the sticky fault bit ``X`` (0) and the stall bit ``Z`` (0). At every
rising edge outside reset, lane ``c`` of domain ``d`` computes the following
from the values before the edge:

- ``N`` is the nominal VID of domain ``d`` (see `Nominal voltage`_).
- The setpoint is ``S = max(F, N - T)``, where ``N - T`` is 0 when ``T > N``.
- The headroom holds when ``N - S >= HR``, that is, ``S + HR <= N``. A
  setpoint raised by the floor thus counts its real headroom, and one above
  ``N`` never regulates.
- The sequencer is ready when it is running (see `Decisions`_) and its VID is
  known.
- The lane may regulate (``A``) when ``LDO_CTRL.ENABLE`` and
  ``LDO_CORE.ENABLE`` of the core are 1, the headroom holds, the sequencer is
  ready, ``X`` is 0 and ``Y`` is 0.
- The droop allows regulation when ``DL`` is 0 or the level of domain ``d``
  (see `Domain levels`_) is below ``DL``.
- The switch time is served (``W``) when ``B >= SW``.

The edge then updates the lane:

1. ``R`` becomes 1 when ``A`` holds, the droop allows regulation, and either
   ``R`` is 1 and ``S <= V``, or ``R`` is 0 and ``W`` holds. Otherwise ``R``
   becomes 0.
2. ``V`` becomes ``S``.
3. ``B`` becomes 0 when the new ``R`` is 1, and otherwise ``B + 1``,
   saturating at 255.
4. ``H`` becomes ``N`` when the new ``R`` is 1. Otherwise it becomes 255 when
   ``W`` holds and ``min(H, N)`` when it does not.
5. ``X`` becomes 1 when ``Y`` is 1, and 0 when software clears it by a write
   of 1 to its bit in ``LDO_FAULT`` while ``Y`` is 0. The edge at which ``X``
   goes from 0 to 1 is called the fault edge of the core.
6. ``Z`` becomes 1 when ``W`` does not hold and either the edge is a fault
   edge or ``Z`` is 1. Otherwise it becomes 0.

A regulating lane whose setpoint falls therefore keeps regulating and takes
the new setpoint at the same edge. A regulating lane whose setpoint rises,
because the rail rose or the trim fell, goes to bypass with the new setpoint
presented, and it regulates again at the first edge at which the bypass has
lasted ``SW`` cycles and ``A`` and the droop allow it. Every bypass, whatever
its cause, lasts at least ``SW`` cycles, so entering regulation only ever
lowers a core from the rail. A lane that leaves regulation at edge ``k`` can
regulate again at edge ``k + SW`` at the earliest, or at edge ``k + 1`` when
``SW`` is 0. A lane out of reset has served its switch time.

Held VID
~~~~~~~~

``H`` is the rail VID whose requirement the core is known to meet. While the
lane regulates, ``H`` is the ``N`` from which its presented setpoint was
made, so it follows ``N`` one edge behind, also when the setpoint is held at
the floor. In the first ``SW`` cycles of a bypass it is the lower of its old
value and ``N``, and afterwards it is 255, which limits nothing because the
core is at the rail.

The held VID of a domain is the minimum of ``H`` over its cores, and 255 for
an empty domain. ``LDO_HELD_VID`` shows it. The sequencer of the domain uses
it in decision 3 only (see `Decisions`_).

A rise of a domain's level thus runs in this order: the voltage command, its
response, ``N`` up, the lanes whose setpoint rose into bypass for ``SW``
cycles while the sequencer waits, the frequency command, and the lanes back
into regulation at their new setpoints. A fall runs: the frequency command,
the voltage command issued, ``N`` and every setpoint down at once, and the
rail down.

Droop bypass
~~~~~~~~~~~~

``o_ldo_regulate`` is registered at edge 5 of the first-droop path (see
`Pipeline`_) from the same domain level as ``o_core_throttle``. When a
sensor sample crosses a threshold and the domain level reaches ``DL``, every
regulating core of the domain is in bypass after the same edge as its
throttle, at most five edges after the sampling edge. The lane regulates
again once the domain level is below ``DL`` and the bypass has lasted ``SW``
cycles.

LDO faults
~~~~~~~~~~

At the fault edge of core ``c`` its lane goes to bypass, its bit in
``LDO_FAULT`` reads 1, ``IRQ_STATUS.LDO_FAULT`` is set, and the core joins
the pending mask of the LDO event source. The bit stays set, and the lane in
bypass, until software writes 1 to it while ``Y`` is 0. A clear while ``Y``
is 1 has no effect and raises no new event. A fault pin that stays high
therefore raises one event, and a new fault edge needs a clear first.

While ``Z`` is 1 after an edge, the throttle of the core is 3 after that
edge (see `Throttle and stretch`_), so the core is stalled from its fault
edge until its bypass has lasted ``SW`` cycles. A fault that arrives while
the lane has served its switch time in bypass stalls nothing.

At every edge, the lowest core in the pending mask is loaded into the holding
register of the LDO event source when that register is empty or the arbiter
takes it at that edge, and the core leaves the mask. Cores with a fault edge
at that edge join the mask after the choice, so a fault enters the holding
register one edge after its fault edge at the earliest. No LDO event is lost
at the holding register, and several cores that fault at one edge are logged
in core order. An event can still be dropped at a full log, as any other.
Reset empties the pending mask.

Per-core voltage invariant
~~~~~~~~~~~~~~~~~~~~~~~~~~

Beside the domain rule of `The frequency-voltage invariant`_, the block keeps
each core's voltage sufficient for its domain's ratio. A core at voltage
``U`` with trim in force ``t`` supports the domain's present ratio when
``U + t`` supports it. The trim in force is as follows:

- While the lane regulates, it is the trim from which its presented setpoint
  was made, that is, ``T`` as it was before the edge that set ``V``.
- In the first ``SW`` cycles of a bypass, it is the trim in force in the
  last cycle in which the lane regulated.
- Otherwise it is 0.

A trim decrease that leaves a setpoint held at the floor does not end
regulation, so the smaller trim is in force from the edge after the write
and is the one that a later bypass keeps.

The rule holds for an LDO that regulates at ``o_ldo_vid`` while
``o_ldo_regulate`` is high, moves its regulated output at a slew of its own,
reaches the rail within ``SW`` cycles of entering bypass, and needs no more
than ``HR`` codes of rail above its setpoint. The only exemption is a core
whose fault pin rose, from the first edge that samples the pin high until
its bypass has lasted ``SW`` cycles. The core is stalled from its fault edge,
two edges after that sample, to the end of the exemption.

A block reset puts every lane in bypass at its first reset edge and returns
``LDO_SWITCH`` to 0, so the trim in force is 0 from that edge while the LDOs
are still on their way to the rail. The rule is therefore not kept for the
LDOs' switch time after a reset edge unless the clock generators are reset
with the block, which `Command ports`_ already asks for.

The telemetry unit keeps estimating each core's current at the rail's
voltage. While cores regulate it therefore overestimates their power by up
to the share of their trim, which keeps capping on the safe side.

Requests that meet
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - Fault edge and a write of 1 to the same ``LDO_FAULT`` bit in one cycle
     - The bit sets. ``Y`` is 1, so the clear has no effect.
   * - Setpoint fall and a droop at one edge
     - The lane goes to bypass with the new setpoint presented.
   * - Setpoint rise during a bypass
     - The bypass goes on as before, and the lane regulates at the setpoint
       presented when it next enters regulation.
   * - Trim or enable written at an edge at which the lane enters regulation
     - The lane decides at that edge with the old value, and from the next
       edge with the new one.
   * - Several fault edges at one edge
     - Each core joins the pending mask, and each is logged in core order,
       one per cycle at most, as the holding register frees.
   * - Fault edge of a core that is still in the pending mask (its earlier
       fault cleared by software before its event was loaded)
     - The core stays in the mask once, so the two faults give one log
       event. ``IRQ_STATUS.LDO_FAULT`` is set at both fault edges.
   * - ``LDO_SWITCH`` written during a bypass
     - ``W`` is judged against the new value from the next edge on. The count
       ``B`` is not restarted, so lowering the setting shortens a bypass in
       progress. Change it only while no lane regulates.

Phase-aligned clock stretching
------------------------------

A resonance that a vector loop pumps gives one supply minimum per period. The
stretch of the first-droop path follows a crossing of the second threshold by
five edges plus the clock generator's own latency, which at 37.5 MHz comes
after the minimum has passed. From release 1.2 the block can lock a tracking
loop to the oscillation of each flagged site and request clock stretch in a
window centred on each predicted supply minimum, early by the latency of the
whole path, so that the stretch is in force at the minimum. The first-droop
path, its five-edge bound and the throttle do not change.

``PHASE_CTRL.ENABLE`` is 0 after reset. With it 0 every tracker is idle, no
prediction is requested, and the block behaves as release 1.1 at every port
and register outside the phase region, except that ``BUILD`` reads release
1.2, bit 12 of ``IRQ_ENABLE`` can be written, and 0xC000 is mapped.
From release 1.3 ``PHASE_RANGE`` holds the clamp range in fractions of the
tracked bin's spacing, with a reset value of 256 (one bin spacing), where
release 1.2 held an absolute increment.

Each site has one tracker. It takes the site's spectrum input (see
`Spectrum input`_) at the full 400 MHz rate, removes the supply level with a
DC blocker, mixes the result with the cosine and sine of a 32-bit phase
``θ`` (in turns, 2**32 a turn), and filters the products into ``I`` and
``Q``. A proportional-integral loop steers the increment ``F`` and the phase
so that ``Q`` is 0 and ``I`` is positive, where the sample follows
``cos θ`` and the supply minimum falls at ``θ`` = 1/2 turn. The tracker then
predicts the phase at which a stretch requested now would take effect and
requests stretch while that phase lies within a window around 1/2 turn.

Settings
~~~~~~~~

The settings are in the phase region (see `Phase region, 0xC000`_). The
global enable ``PHASE_CTRL.ENABLE``, the site enables ``PHASE_SITE_EN``,
``STRETCH_LEAD`` (``L``) and ``STRETCH_WIDTH`` (``W``) take effect at once:
a write changes the setting at the edge that completes it, and the trackers
use the new value from the next edge on. The loop settings are the DC shift
``DCS``, the offsets ``LPO``, ``KPO`` and ``KIO``, the frequency range
``RANGE``, the amplitude threshold ``AMP``, the settle count ``SETTLE``, and
the lock and unlock counts ``LOCKN`` and ``UNLOCKN``. A write to a loop
setting while ``PHASE_CTRL.ENABLE`` is 1 completes with ``PSLVERR`` and
changes nothing, so the loop settings never change under a running tracker.

.. list-table::
   :header-rows: 1

   * - Setting
     - Default
     - Meaning
   * - ``DCS``
     - 8
     - shift of the DC blocker's pole at ``K`` up to 6
   * - ``LPO``
     - 3
     - low-pass shift above the base ``K``
   * - ``KPO``
     - 6
     - proportional shift above ``K``
   * - ``KIO``
     - 11
     - integral shift above ``2 K``
   * - ``RANGE``
     - 256
     - largest distance of ``F`` from its seed, 1/256 of the tracked bin's
       spacing
   * - ``AMP``
     - 1,024
     - amplitude threshold on ``Iv``
   * - ``SETTLE``
     - 2,048
     - cycles after a preload before a tracker may start
   * - ``LOCKN``, ``UNLOCKN``
     - 1,024, 512
     - cycles to gain and to lose lock, in units of ``2**LS`` cycles
   * - ``W``
     - 64
     - window width, ``W / 256`` of a turn
   * - ``L``
     - 0
     - clock generator's latency from ``o_clk_stretch`` to the first
       stretched cycle

Set ``L`` to the number of cycles from the cycle in which ``o_clk_stretch``
of a domain rises to the first cycle that the clock generator stretches.

Arithmetic
~~~~~~~~~~

All values below are integers. ``floor(a / 2**k)`` is written ``a >> k`` and
is an arithmetic shift of the exact value, so it rounds towards minus
infinity. A phase or a sum that is said to wrap is taken modulo 2**32.
Nothing else overflows. ``clz(v)`` is the number of leading zeros of ``v`` as
a 32-bit value, and 31 for ``v = 0``. ``msb(v)`` is the index of the highest
set bit of ``v > 0``.

The tables are ``COS(p) = round(511 * cos(2 pi p / 256))`` and
``SIN(p) = round(511 * sin(2 pi p / 256))`` for ``p`` from 0 to 255, and
``RECIP(R) = floor((2**24 + R / 2) / R)`` for every even ``R`` from 4 to 64.

Tracker state
~~~~~~~~~~~~~

Each tracker ``s`` has the following registers, all 0 after reset:
the DC blocker's previous input ``xp``, state ``y``, output ``b`` and shift
``DS``, the settle count ``n`` (saturating at 65,535), the state ``st`` (``IDLE``,
``SEED`` or ``TRACK``), the seed bin ``j``, the seed word ``sw``, ratio
``sr`` and block length ``sn``, the issue count ``si`` (0 to 2), the range
``G``, the seed ``F0``, the base ``K``, the bounds ``lo`` and ``hi``, the
lock bit ``lk`` and its count ``c``, the table
values ``cv`` and ``sv``, the products ``mi`` and ``mq``, the filters ``I``
and ``Q``, the normalization stages ``m1``, ``q1``, ``z2``, ``k2`` and
``q2``, the error ``e``, the proportional term ``P``, the integrator ``Fx``
(40 bits, 8 of them fraction bits), the step ``D``, the phase ``θ``, the
lead ``LD`` and the request ``rq``. The increment is ``F = Fx >> 8``,
``Iv = I >> 10`` and ``Qv = Q >> 10``.

In a cycle, with the values before the edge that ends it:

- ``x`` is the site's spectrum input.
- The tracker is active (``act``) when ``PHASE_CTRL.ENABLE`` is 1, bit ``s``
  of ``PHASE_SITE_EN`` is 1, and the site is not in sensor fault
  (``FAULT_LIVE``, see `Missing and stuck samples`_).
- A bin is flagged when its flag is set (see `Flags`_). The best bin is the
  flagged bin with the highest average (see `Averages`_), the lowest index on
  a tie. The site is flagged when any bin is.
- The word of bin ``k`` is the word carried by that bin's last result (see
  `Bin results`_), 0 before the first one. ``R`` is the ratio that the
  decimator uses in the cycle (see `Decimated samples`_).
- ``BLOCK_LOG`` is the block length in force in the cycle (see `Blocks`_
  and ``SPEC_ACTIVE``).
- The tracker is settled when ``n >= SETTLE``.
- ``F`` is clear of its edges when ``lo < F < hi``.
- Lock is good when ``Iv > 0``, ``8 |Qv| < Iv``, ``Iv >= AMP`` and ``F`` is
  clear of its edges, and bad when ``Iv <= 0``, ``4 |Qv| >= Iv`` or
  ``2 Iv < AMP``.
- The effective shifts are ``LPS = min(K + LPO, 31)``,
  ``KPS = min(K + KPO, 31)`` and ``KIS = min(2 K + KIO, 39)``.
- The count scale is ``LS = min(max(K - 6, 0), 8)``, and the lock and unlock
  counts are ``LT = LOCKN * 2**LS`` and ``UT = UNLOCKN * 2**LS``.

DC blocker
~~~~~~~~~~

At every edge ``DS`` becomes ``min(DCS + LS, 15)``, so the pole
``1 - 2**-DS`` moves towards 1 as the base grows. The blocker leads a tone
of increment ``F`` by about ``atan(2**-DS * 2**32 / (2 pi F))``, and
growing ``DS`` with the base keeps that lead below 4.6 degrees at
``DCS = 8`` for every tone of the passband, where a fixed pole would lead
the 195 kHz tone by 52 degrees. When ``act`` is 0 the blocker is held
preloaded: ``xp = x``, ``y = 0``, ``b = 0`` and ``n = 0``. When ``act`` is
1:

- ``y`` becomes ``y + 256 (x - xp) - (y >> DS)``,
- ``xp`` becomes ``x``,
- ``b`` becomes ``y >> 8`` (the old ``y``) saturated to -2,048 to 2,047,
- ``n`` becomes ``n + 1``.

An enable, and a sensor fault that clears, therefore start the blocker from
the present sample with a zero output, so the supply level never enters
``b`` as a step, and a tracker can start ``SETTLE`` cycles later at the
earliest.

Start, run and stop
~~~~~~~~~~~~~~~~~~~

At every edge the tracker first forms the next lock bit ``lk'``: 0 when
``act`` is 0 or ``st`` is not ``TRACK``; otherwise, with ``lk`` 0, 1 when
lock is good and ``c + 1 >= LT``; with ``lk`` 1, 0 when lock is bad and
``c + 1 >= UT``; otherwise ``lk``. The count ``c`` becomes 0 when
``lk'`` differs from ``lk`` or ``st`` is not ``TRACK``. Otherwise, with
``lk`` 0 it becomes ``c + 1`` when lock is good and 0 when it is not, and
with ``lk`` 1 it becomes ``c + 1`` when lock is bad and ``c - 1`` when it is
not, stopping at 0. It saturates at 2**24 - 1. A locked tracker therefore
loses lock once its bad cycles outnumber the others by ``UT``, also when a
tone that has moved away beats through the good region once a beat period.

The counts grow with the base because a tone that the loop has not pulled
in passes through the good region in a time that grows with its period, and
``F`` must stay clear of its edges because a tone beyond the range holds
``F`` at an edge, from where it can pass through the good region arbitrarily slowly.
Up to ``K = 6``, which takes in every tone from 3.125 MHz up, the counts
are in cycles as in release 1.2. With ``RANGE`` 0, ``F`` is never clear of
its edges, so no tracker gains lock.

The state then changes as follows. A start, or a restart, loads ``j`` with
the best bin, ``sw`` with its word, ``sr`` with ``R`` and ``sn`` with
``BLOCK_LOG``, and sets ``st = SEED`` and ``si = 0``.

1. When ``act`` is 0, ``st`` becomes ``IDLE``.
2. In ``IDLE``, the tracker starts when the site is flagged and the tracker
   is settled.
3. In ``SEED`` or ``TRACK``, the tracker runs on when ``lk'`` is 1 or bin
   ``j`` is flagged. Otherwise it restarts when the site is flagged, and
   becomes ``IDLE`` when it is not.

A locked tracker is therefore never reseeded by a flag drop, a change of its
bin's settings or a new ratio. It stops only by losing lock with no flag set,
by a sensor fault or by a disable. An unlocked tracker whose bin unflags
restarts on another flagged bin, or stops.

At every edge after which ``st`` is not ``TRACK``, and at the edge that
takes a seed, ``cv``, ``sv``, ``mi``, ``mq``, ``I``, ``Q``, ``m1``, ``q1``,
``z2``, ``k2``, ``q2``, ``e``, ``P``, ``D`` and ``θ`` become 0, and so does
``Fx`` except as the seed sets it.

Seed
~~~~

One multiplier serves every tracker. A slot count ``k`` runs from 0 to
``NUM_SITES - 1`` and back to 0, one step per edge, starting at 0 after
reset. In a cycle ``t`` with ``k = s``, tracker ``s`` has the multiplier:

- When ``st`` is ``SEED`` and ``si`` is 0, it issues its range and ``si``
  becomes 1. At edge ``t + 5``, provided the tracker has neither stopped
  nor restarted since and does neither at that edge, ``G`` becomes
  ``(RANGE * RECIP(sr)) >> sn``, which is ``RANGE / 256`` of the bin
  spacing ``2**32 / (sr * 2**sn)``.
- When ``st`` is ``SEED`` and ``si`` is 1, it issues its seed and ``si``
  becomes 2. At edge ``t + 5``, with the same proviso, ``F0`` becomes
  ``(sw * RECIP(sr)) >> 16`` (the seed ``sw * 2**8 / R`` in turns per
  cycle), and at that edge ``Fx = F0 * 256``, ``K = clz(F0)``,
  ``lo = max(F0 - G, 0)``, ``hi = min(F0 + G, 2**32 - 1)`` and
  ``st = TRACK``.
- Otherwise it issues its lead, and at edge ``t + 5`` ``LD`` becomes
  ``((7 + L) * F) mod 2**32``, with ``L`` and ``F`` as they were in cycle
  ``t``.

The multiplier forms ``(RANGE * 2**(16 - sn) * RECIP(sr)) >> 16`` for the
range, which equals ``G`` exactly and is below 2**32. ``G``, ``LD`` and
``K`` are not cleared by a stop or a restart. A restart at the edge that
ends an issue cycle wins, so ``si`` is 0 after it and the new bin gets its
own range and seed. A tracker takes its seed at most ``2 NUM_SITES + 5``
edges after it starts.

Loop
~~~~

At every edge at which ``st`` is ``TRACK`` before and after the edge, with
``p`` the top 8 bits of ``θ``:

- ``cv = COS(p)``, ``sv = SIN(p)``,
- ``mi = b * cv``, ``mq = b * sv``,
- ``I = I + ((1024 mi - I) >> LPS)``, ``Q = Q + ((1024 mq - Q) >> LPS)``,
- ``m1 = max(|I|, |Q|)``, ``q1 = -Q``,
- ``z2 = (m1 = 0)``, ``k2 = msb(m1)`` (0 when ``m1`` is 0), ``q2 = q1``,
- ``e = 0`` when ``z2``, otherwise ``(q2 * 2**14) >> k2``,
- ``P = (e * 2**18) >> KPS``,
- ``Fx = min(max(Fx + ((e * 2**26) >> KIS), lo * 256), hi * 256 + 255)``,
- ``D = (F + P) mod 2**32``,
- ``θ = (θ + D) mod 2**32``.

Every right side uses the values before the edge, so each line is one
pipeline stage. ``e`` lies from -2**15 to 2**15 - 1 (an error of magnitude
at most 2 in units of 2**14), because ``|q2| <= m1 < 2**(k2 + 1)``. With ``x = A cos φ`` the
filters settle at ``Iv ≈ 255.5 A cos(θ - φ)`` and
``Qv ≈ 255.5 A sin(θ - φ)``. The error ``-Q`` normalized by the leading one
of ``max(|I|, |Q|)`` keeps the loop gain within a factor of two near lock
and bounded at any phase, and the shifts follow the base ``K`` of the seed,
so the loop bandwidth scales with the tone. The 8 fraction bits of ``Fx``
keep the integral step exact down to the R = 64 tones, where ``KIS``
exceeds 31.

The lock band of a tracker is ``|F - f| < 2**(30 - KPS) + 2**28 / LT``,
with ``f`` the tone in the units of ``F``. While lock is good, ``|e|`` is
about 2**12 at most, so the step ``D`` differs from ``F`` by up to
``2**(30 - KPS)``, and a phase that stays within the good region (0.04 of
a turn) for ``LT`` cycles has a step less than ``2**28 / LT`` from the
tone. A tracker that gains lock with ``F`` outside its lock band has
locked falsely.

``θ`` in cycle ``t`` belongs to the sensor code presented in cycle ``t - 4``
(and sampled at the edge that ends it),
and a request formed from it is at ``o_clk_stretch`` in cycle ``t + 3``.
The two delays sum to ``D_in + D_out = 7`` cycles, which is the 7 in
``LD``.

Requests
~~~~~~~~

At every edge ``rq`` becomes 1 when ``lk'`` is 1, ``Iv >= AMP``, and the
predicted phase ``θp = (θ + LD) mod 2**32`` lies in the window, that is
``(θp - 2**31 + W * 2**23) mod 2**32 < W * 2**24``. Otherwise it becomes 0.
A tracker that stops, restarts or loses lock thus has ``rq = 0`` after that
edge, and ``W = 0`` requests nothing.

The predicted request of domain ``d`` is a register set at every edge to the
OR of ``rq`` over the sites whose ``SITE_MASK`` has bit ``d`` set. It enters
the stretch register of the domain at the next edge (see
`Throttle and stretch`_). A locked site's request is high for ``W / 256`` of
each period of its tone, within one cycle, and no domain gets a predicted
request unless one of its mask sites is locked.

Lock events
~~~~~~~~~~~

A tracker gains lock at an edge at which ``lk`` goes from 0 to 1, and loses
lock at an edge at which ``lk`` goes from 1 to 0, whatever the cause (lost
lock, a sensor fault or a disable). Every loss of lock sets
``IRQ_STATUS.PHASE_LOST``, at the edge given in `Event sources`_.

Each site has a pending gained bit and a pending lost bit, each with the bin
``j`` the tracker ran on at the event's edge. At every edge, when the holding
register of the phase event source is empty or the arbiter takes it at that
edge, the pending event of the lowest site is loaded, a gained event before
a lost one of the same site, and its bit clears. Events of the present edge
join the pending bits after the choice, and an event of a site whose bit of
the same kind is still set leaves one pending event with the newer bin. No
phase event is lost at the holding register. Reset clears every pending bit.

Requests that meet
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - Lock gained and lock lost of one site pending together
     - The gained event is logged first.
   * - A site's flag drops and its bin's settings change while it is locked
     - The tracker runs on with its seed, ``F`` and ``θ``.
   * - ``PHASE_CTRL.ENABLE`` cleared while trackers are locked
     - Every locked tracker loses lock at the edge after the write, each
       raises a lost event, and ``IRQ_STATUS.PHASE_LOST`` is set.
   * - A loop setting and ``PHASE_CTRL`` written while ``ENABLE`` is 1
     - The loop setting write completes with ``PSLVERR``. Clear
       ``ENABLE`` first, then write the loop settings.
   * - Predicted request and level 2 on one domain
     - ``o_clk_stretch`` is high. The two terms are ORed.

Budget sharing between sockets
------------------------------

A platform of up to ``NUM_SOCKETS`` sockets, each with its own Winkler-PCU,
has one platform power budget ``P``. From release 1.3 the blocks can divide
``P`` among the sockets by weighted max-min over their demands, so that a
socket that needs little lends its excess to the others. The blocks exchange
fixed-length frames over a sideband link, and at no edge can the sockets'
grants together exceed ``P``, whatever the link loses.

Every block has a member. The block whose socket ID is 0 also runs the
coordinator, which talks to its own member through an internal loopback. All
quantities below are in the budget's power units. ``S``, ``H``, ``D``, ``F``,
``C_s``, targets and grant values are 22-bit values, ``P`` is 25 bits and a
weight ``W`` is 8 bits, with 0 allowed.

With sharing disabled, the reset state when ``i_share_strap`` is low, the
block behaves as release 1.2 at every port and register, except that
``BUILD`` reads release 1.3, bits 13 and 14 of ``IRQ_ENABLE`` can be
written, the sharing region at 0xD000 is mapped, and ``o_link_tx_valid`` is
low.

Straps and enable
~~~~~~~~~~~~~~~~~

``i_socket_id``, ``i_socket_count`` and ``i_share_strap`` are straps, which
the block reads directly. They must be stable from at least two ``i_clk``
cycles before the last reset edge until ``i_rst_n`` falls again, because
``SHARE_CTRL.ENABLE``, ``P`` and the coordinator's table, sum and held ``P``
take their reset values from them at every reset edge. The straps are in
error when ``i_socket_count`` is 0 or above ``NUM_SOCKETS``, or
``i_socket_id`` is not below ``i_socket_count``.

``SHARE_CTRL.ENABLE`` enables the member and, at socket 0, the coordinator.
It resets to 1 when ``i_share_strap`` is high and the straps are not in
error, and to 0 otherwise. A socket whose strap is high therefore leaves
every reset with sharing enabled and ``S = F``, and is never uncapped after a
reset in mid-operation. Software can clear ``ENABLE`` at any time and set it
while the straps are not in error and ``P`` is at least ``i_socket_count``
times ``F``. A write that sets it otherwise completes with ``PSLVERR``.

The edge that sets ``ENABLE``, and the last reset edge when it resets to 1,
is the start edge of the member and the coordinator. The block acts at an
edge on ``ENABLE`` as it reads in the cycle that the edge ends, so at the edge
that clears ``ENABLE`` the member and the coordinator act a last time. From
the next edge they stop, no new frame is started, and the frame that is being
sent is completed. While sharing is disabled the member, the receiver, the
waiting report and the grant slots are held in their start state, and
``SHARE_MEMBER`` reads 0. The receiver ignores ``i_link_rx_valid``, and a
frame that is open when sharing is disabled is discarded without being
counted. The counters keep their values until the next start edge.

Disabling sharing takes ``S`` out of the budget at the next edge. Software
must do so only with the platform's consent, for example after setting
``BUDGET_CEIL`` to ``F``, because the coordinator counts a disabled member at
its floor once the member has been out of contact for the quiet time.

Link
~~~~

The link port is synchronous to ``i_clk``. The transmit side carries one
16-bit beat per cycle with ``o_link_tx_valid`` and ``i_link_tx_ready``, and
the receive side takes one beat in every cycle in which ``i_link_rx_valid``
is high, with no back-pressure. ``o_link_tx_sof`` and ``i_link_rx_sof`` mark
the first beat of a frame.

A frame has seven beats. Beat 0 carries the header, beats 1 to 5 carry an
80-bit payload, beat ``k + 1`` holding payload bits ``[16k+15:16k]``, and
beat 6 carries the CRC.

.. list-table:: Header, beat 0
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - [15:12]
     - ``TYPE``
     - 1 ``REPORT``, 2 ``GRANT``
   * - [11:8]
     - ``SRC``
     - socket ID of the sender
   * - [7:4]
     - ``DST``
     - socket ID of the receiver
   * - [3:0]
     - ``SEQ``
     - in a ``GRANT``, its sequence number; in a ``REPORT``, the sequence
       number of the last grant that the member applied

.. list-table:: Payload of a ``REPORT``
   :header-rows: 1

   * - Bits
     - Field
   * - [21:0]
     - ``H``
   * - [43:22]
     - ``D``
   * - [65:44]
     - ``F`` of the member
   * - [73:66]
     - ``W``
   * - [74]
     - ``ACK``, 1 when the member has applied a grant since its start edge
       (``SEQ`` is then valid)
   * - [79:75]
     - 0

.. list-table:: Payload of a ``GRANT``
   :header-rows: 1

   * - Bits
     - Field
   * - [21:0]
     - ``VALUE``, the share granted
   * - [43:22]
     - ``F`` of the coordinator
   * - [49:44]
     - ``T``, the contact timeout in control periods
   * - [79:50]
     - 0

The CRC is CRC-16 with the polynomial 0x1021 and the initial value 0xFFFF,
computed over beats 0 to 5, most significant bit of beat 0 first, with no
reflection and no final XOR. A receiver that runs the same CRC over all
seven beats obtains 0.

Receiving
~~~~~~~~~

A beat with ``i_link_rx_sof`` high opens a frame. When a frame is already
open it is dropped as short. Beats with ``i_link_rx_valid`` low are ignored,
so a frame may arrive with gaps. A beat without ``i_link_rx_sof`` while no
frame is open is discarded, and the first such beat after a frame or a start
edge counts as one short frame. A short frame is counted at the edge that
ends the cycle after the beat that shows it. When the seventh beat of an
open frame arrives in cycle ``n`` the frame is judged, and at the edge that
ends cycle ``n + 1`` it is either taken or dropped and counted, by the first
rule that it fails:

.. list-table::
   :header-rows: 1

   * - Order
     - Rule
     - Counter
   * - 1
     - the CRC over the seven beats is 0
     - ``SHARE_DROP_CRC``
   * - 2
     - ``TYPE`` is ``REPORT`` at socket 0, or ``GRANT`` at any other socket
     - ``SHARE_DROP_TYPE``
   * - 3
     - ``DST`` is the socket's ID
     - ``SHARE_DROP_DEST``
   * - 4
     - ``SRC`` is below ``i_socket_count``, and is 0 in a ``GRANT`` and not 0
       in a ``REPORT``
     - ``SHARE_DROP_SRC``

A frame that passes every rule is counted in ``SHARE_RX_FRAMES`` and
delivered to the member (a ``GRANT``) or the coordinator (a ``REPORT``) at
that edge. Socket 0 takes no ``GRANT`` from the port, because its member is
served by the loopback. Short frames are counted in ``SHARE_DROP_SHORT``.
Every counter is 16 bits, saturates at 65,535, and is cleared by reset and
at every start edge.

Transmitting
~~~~~~~~~~~~

A frame starts at an edge at which the transmitter is idle and a frame is
waiting. Its fields are taken at that edge from the values of the cycle that
the edge ends, and beat 0 is presented in the next cycle. ``o_link_tx_valid``
then stays high until beat 6 is accepted, each beat is held while
``i_link_tx_ready`` is low, and the next beat follows in the cycle after a
beat is accepted. A frame is sent at the edge at which its beat 6 is
accepted, where ``SHARE_TX_FRAMES`` counts it, and the transmitter is idle
again from that edge, so the next frame can start at that same edge. Back-pressure can last any number of cycles, and
nothing times out on it.

A member at a socket other than 0 has one waiting report. The coordinator
has one grant slot per destination and a queue of the slots in the order in
which they were filled. A grant issued to a socket whose slot still waits
replaces the waiting grant and keeps its place in the queue. When a report
and a grant both wait, they are sent in turn. At socket 0 the member's
reports and the grants to socket 0 take the loopback instead: a report
requested at edge ``e`` reaches the coordinator at edge ``e + 1`` with the
values of the cycle that ``e + 1`` ends, and a grant to socket 0 issued at
edge ``e`` is taken by the member at edge ``e + 1``, which is also the edge
at which it counts as sent. The loopback is not counted. A grant frame sent
at the edge of a loopback delivery counts as sent for the coordinator's
timers one edge later, because the coordinator takes one sent grant per
edge.

``o_link_tx_valid`` falls at the first edge of reset, as every other control
output does, and depends on no input combinationally. A beat that the fabric
accepts in the cycle that this edge ends is on the link, but the frame goes
no further, and a frame cut by a reset is a short frame at its receiver.

Member
~~~~~~

The member keeps the share ``S``, the number of the last grant it applied,
with a valid bit, the ``F`` that grant carried, a contact state and a
contact timer. At its start edge ``S = F``, no grant is applied, the state is
``NONE`` and the timer is stopped. While sharing is disabled ``S`` follows
``F``.

While sharing is enabled, the package budget of the capping unit is the
lower of the release 1.2 budget (see `Budget`_) and ``S``, and the binding
input is 5 when ``S`` is below the release 1.2 budget.

The hold ``H`` is the largest of ``S``, the budget of the allocation pass
whose grants are in force (``ALLOC_BUDGET``) and the budget sampled by a pass
in progress. ``H`` bounds the sum of the grants at ``o_core_grant`` now and
until the next ``S`` has been applied by a pass. The demand ``D`` is the
lower of the sum of the cores' demands ``d`` of the pass whose grants are in
force and the release 1.2 budget. Both are registers and are 0 in the cycle
after reset. At every edge ``H`` takes the largest of the ``S`` that the edge
sets and the two budgets of the cycle that the edge ends, so that a report
never names a grant whose ``S`` its ``H`` lacks, and ``D`` takes the lower of
the demand sum and the release 1.2 budget of that cycle. While sharing is
disabled, ``H`` and ``D`` (``SHARE_H`` and ``SHARE_D``) are not specified
after the cycle that follows reset.

A ``GRANT`` carries a ``VALUE`` of at least its own ``F``, and a grant with a
lower ``VALUE`` is outside this specification. A ``GRANT`` taken at edge ``g``
acts as follows:

- When no grant has been applied since the start edge, or its ``SEQ``
  differs from the last applied, ``S`` becomes its ``VALUE`` at edge ``g``,
  and its ``SEQ`` and ``F`` are kept. A grant with the same ``SEQ`` changes
  neither ``S`` nor what is kept.
- Either way the contact timer restarts at edge ``g`` with ``T * 4,000``
  cycles, the state becomes ``CONTACT``, and an answer is owed. A grant that
  ends the ``LOST`` state raises a ``MEMBER_REGAINED`` event.
- The answer is requested one edge after the first allocation pass that
  samples its budget in a cycle after edge ``g`` registers its grants, at
  the edge that ends the pass's done cycle. ``H`` then holds that pass's
  budget in place of the earlier one.

A report is also requested at every ``SHARE_EPOCH``-th period strobe edge
after the start edge. Requests made while a report waits are merged with
it. A request at the edge at which the waiting report's frame starts is not
merged, because that frame carries the values from before the request, and
waits for the next frame. A report carries ``H``, ``D``, ``W`` and ``F`` of
the cycle in which its frame starts (see `Transmitting`_), with ``ACK`` and
``SEQ`` naming the last applied grant.

When the contact timer, running in ``CONTACT``, reaches 0 at edge ``x``,
``S`` becomes the lower of the member's ``F`` and the ``F`` of the last
applied grant at edge ``x``, the state becomes ``LOST`` and a ``MEMBER_LOST``
event is raised, which sets ``IRQ_STATUS.SHARE_CONTACT`` at the edge given in
`Event sources`_. The applied bit
clears at the same edge, so no report sent after the fall names a grant from
before it (``ACK`` is 0), and the next grant is applied whatever its
``SEQ``. Reports go on every epoch. Only a grant raises ``S``.

Coordinator
~~~~~~~~~~~

For every socket ``s`` below ``i_socket_count`` the coordinator keeps the
committed value ``C_s``, the pending value with a valid bit, the last report
(``H``, ``D``, ``F``, ``W``, ``ACK``, ``SEQ``) with a seen bit, a contact
state (``START``, ``CONTACT``, ``QUIET`` or ``OUT``), the number of its
newest grant, the count of unanswered grants, a held-increase bit, the
target, the ``T`` of the last grant sent, and timers. ``C_s`` bounds every
value that ``H_s`` has or can come to have from a grant already issued, and
the pending value is the largest value issued since the last answer. ``P``
and ``F`` below are the coordinator's own settings. While the coordinator is
stopped it takes no report and its table, status and timers hold their
values.

The coordinator changes its table by at most one read-modify-write per
cycle, so that no two operations act on one stale sum. In a cycle in which
several are due, the first of these is done and the others wait: a report,
a reclaim, an epoch issue, a retry, a held issue.

*Reports.* A report of socket ``s`` answers when its ``ACK`` is 1 and its
``SEQ`` is the number of the newest grant issued to ``s`` since the start
edge, so no report answers before the first grant to ``s``. Every grant
issued before it then arrived before the report was sent or never will, so
an answer sets ``C_s = max(F, F_s, H_s)``, clears the pending value and sets
the unanswered count to 0. Any other report sets
``C_s = max(F, F_s, H_s, pending)``. In ``OUT`` a report leaves ``C_s`` as
it is, whether it answers or not, because a member that has been out of
contact for the quiet time holds at most its floor and a higher ``H`` was
sent before its fall. Every report replaces the last report. A report whose ``F`` differs
from the coordinator's raises a ``FLOOR_MISMATCH`` event for ``s``, once until
a report of ``s`` carries an equal ``F``. The event sets
``IRQ_STATUS.SHARE_FLOOR`` at the edge given in `Event sources`_.

*Epoch.* At every ``SHARE_EPOCH``-th period strobe edge after the start
edge, the coordinator takes a copy of its table and computes a target for
each socket. Let ``X = max(0, P - sum of C_s over sockets not in CONTACT -
F * (sockets in CONTACT))`` and, for each socket in ``CONTACT``, its want
``w_s = max(0, D_s - F)``. When the wants sum to at most ``X`` each such
socket gets ``w_s + floor(mu * W_s)``, with ``mu`` the largest value on the
grid for which the terms ``floor(mu * W_s)`` sum to at most ``X`` less the
sum of the wants. Otherwise each gets ``min(w_s, floor(lambda * W_s))``, with
``lambda`` the largest value on the grid for which these terms sum to at
most ``X``. The grid holds the multiples of 1/256 from 0 to
``2**22 - 1/256``, and the sums are exact. The target of a socket in
``CONTACT`` is ``min(F + its part, 2**22 - 1)``, and that of any other
socket is ``F``. The targets are registered at most 1,000 cycles after the
strobe edge, and ``SHARE_EPOCHS`` counts at that edge.

*Issue.* Then, one table operation each, the coordinator issues a grant to
every socket that was in ``CONTACT`` in the copy and whose target is at
most its ``C_s`` (a decrease, or a keep-alive of the same value), and a probe
grant of ``F`` to every socket that was ``OUT``, in socket order. It then
issues to every socket in ``CONTACT`` whose target is above its ``C_s``, in
socket order, after raising ``C_s`` by ``min(target - C_s, max(0, P - sum of
C))``. Such a grant carries the raised ``C_s``, and its held bit is set when
``C_s`` is still below the target. A socket whose target is at most its
``C_s`` by then is issued its target as above. A socket that has left the
state it had in the copy is skipped. Every grant carries ``F`` and
``SHARE_TIMEOUT`` as its ``T``, takes the next sequence number of its socket
(modulo 16), raises the pending value to its value and adds one to the
unanswered count, which stops at 15. A probe is the exception: every probe
of one ``OUT`` spell carries the same number, the one after the newest grant
issued before the reclaim (1 after the start quiet time, because the
numbers are 0 at the start edge), so that a report that names it was sent
after a probe arrived. The reclaim takes that number as the socket's newest,
which ``SOCK_STATE`` then shows, so that in ``OUT`` only a report that names
it can answer. A probe changes neither the pending value nor the
unanswered count, and numbers advance again from the first grant after the
socket returns to ``CONTACT``. An epoch strobe edge that comes before
the issue of the last epoch has finished takes a new copy, and the rest of
that issue is dropped.

*Held increases.* A socket in ``CONTACT`` with its held bit set and no
unanswered grant is issued again, by the same rule, in a cycle in which
``P`` exceeds the sum of ``C``. The held bit clears when ``C_s`` reaches the
target, when the socket leaves ``CONTACT``, and at the edge at which the
targets of the next epoch are registered.

*Retry.* When the newest grant of a socket in ``CONTACT`` has been
unanswered for ``SHARE_RETRY * 4,000`` cycles after the edge at which it was
sent, the same value is issued again under the next sequence number.

The coordinator sees the edge at which a grant to a socket counts as sent,
but not which grant was sent. It takes the first such edge after an issue to
a socket as the edge at which the newest grant was sent, and the first such
edge after the unanswered count leaves 0 as the edge at which the oldest
unanswered grant was sent. A frame of an older grant that ends after a newer
grant is issued can therefore start the retry time of the newer one early.

*Loss and reclaim.* A socket leaves ``CONTACT`` at the edge at which its
oldest unanswered grant has been unanswered for ``SHARE_LOSS * 4,000``
cycles after the edge at which it was sent, or its unanswered count reaches
8, whichever direction of the link is cut. The grant that brings the count
to 8 is counted but never sent. A report taken at the same edge is handled
first. The socket is then ``QUIET``: a grant waiting in its slot is
dropped, a ``SOCKET_LEFT`` event is raised, which sets
``IRQ_STATUS.SHARE_CONTACT`` at the edge given in `Event sources`_, and
nothing more is sent to it until ``(T + 3) * 4,000`` cycles after
the edge at which the last grant to it was sent, with ``T`` that grant's,
which is ``SHARE_TIMEOUT`` because that register holds still while sharing
is enabled.
The three periods cover the link's latency, the frame and the allocation
pass that applies the member's fall. A grant frame that was being sent when
the socket left contact counts, so the quiet time restarts from its last
beat. At the end of the quiet time the socket is reclaimed:
``C_s = max(F, F_s)``, with ``F_s`` the floor of its last report or ``F``
when none was seen, the pending value and unanswered count clear, the state
becomes ``OUT`` and a ``SOCKET_RECLAIMED`` event is raised. An ``OUT``
socket is probed once an epoch and returns to ``CONTACT`` at a report that
answers its probe number, except the first report taken after its reclaim,
which can be older than its member's fall. ``C_s`` stays as it is at that
report (see *Reports*), and the next epoch's issue sets the socket's share.

*Start.* At the start edge every socket is in ``START`` with ``C_s = F``,
and the coordinator sends nothing for the start quiet time of
``(63 + 3) * 4,000`` cycles, the largest ``T`` a grant can carry plus three
periods, so that every member that holds a grant from before has fallen to
its floor. Reports taken meanwhile are handled as above. At its end every
socket is reclaimed as above, one per cycle in socket order, and the first
probes go out at the next epoch. ``SHARE_COORD`` shows the start quiet time
as running until the last of these reclaims, and the guarantee below holds
from that edge.

*Times.* ``SHARE_EPOCH`` and ``SHARE_RETRY`` must be longer than the round
trip of a grant and its answer: two link latencies, up to one control
period until the member's next pass, and the pass. At the fabric's latency
bound of one period that is a little over three periods, so each must be at
least 4 there. With shorter times the answer to a grant arrives after a
newer grant has been issued and so never answers, a socket in ``CONTACT``
collects eight unanswered grants and leaves, and an ``OUT`` socket is never
taken back. ``SHARE_LOSS`` must be longer than the round trip too.

*Changes of P.* ``P`` can be written at any time, and is used from the next
epoch and for every raise from the next edge. After a lowering, the sum of
``C`` comes within the new ``P`` once every decrease has been answered or
reclaimed. Until then the table is held to the earlier ``P``. At every edge
at which the coordinator acts, ``SHARE_HELD_P`` takes ``P`` when the sum of
``C`` is at most ``P``, both as they are after that edge, and otherwise keeps
its value. It therefore reads ``P`` in every cycle in which ``SHARE_SUM``
reads at most ``P``.

Guarantee
~~~~~~~~~

With every socket's straps, floor and settings alike, the sum of ``C_s``
stays within ``SHARE_HELD_P`` outside the start quiet time, each ``C_s``
bounds ``H_s`` and the grants in flight to ``s``, and so the sum of every
socket's grants stays within ``P``, or within the earlier ``P`` after a
lowering until the decreases are answered or reclaimed. This holds with any
loss, corruption or cut of the link, with resets and with back-pressure.
Floors must be equal. A member with a higher floor than the coordinator's
that is never heard from is outside the guarantee, as is a socket whose
sharing software disables without the platform's consent.

Events and interrupts
~~~~~~~~~~~~~~~~~~~~~

The sharing events enter the log through source ``3S + 22`` with ``TYPE`` 12
``SHARE``. ``INDEX`` is the socket (the block's own ID for the member's
events) and ``DATA[2:0]`` the kind: 1 ``MEMBER_LOST``, 2
``MEMBER_REGAINED``, 3 ``SOCKET_LEFT``, 4 ``SOCKET_RECLAIMED``, 5
``FLOOR_MISMATCH``. Each kind has a pending bit, one per socket for the
coordinator's kinds. At every edge, when the holding register of the source
is empty or the arbiter takes it at that edge, the first pending event is
loaded in the order ``MEMBER_LOST``, ``MEMBER_REGAINED``, then for each
socket from 0 up its ``SOCKET_LEFT``, ``SOCKET_RECLAIMED`` and
``FLOOR_MISMATCH``, and its bit clears. Events of the present edge join the
pending bits after the choice, and one whose bit is still set is merged with
it. Its ``TIME`` is that of the edge that loads the holding register.

Requests that meet
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - A port report and a loopback report due in one cycle
     - The port report is taken first, and the loopback report waits a
       cycle in its register.
   * - A grant issued to a socket whose slot still waits
     - The new grant replaces the waiting one, with its own sequence
       number. The replaced grant is never sent, but it was counted.
   * - A grant and the contact timer's expiry at one edge of a member
     - The grant wins: the member stays in ``CONTACT`` and ``S`` is the
       grant's.
   * - A report and the loss of its socket at one edge
     - The report is handled first. An answer keeps the socket in
       ``CONTACT``.
   * - ``SHARE_CTRL.ENABLE`` cleared while a frame is being sent
     - The frame is completed, and no frame starts after it.
   * - A write of ``P`` below ``i_socket_count * F``
     - ``PSLVERR``, and ``P`` is unchanged.

Protocol model
~~~~~~~~~~~~~~

The member and coordinator rules above are checked by a Murphi model of their
messages, ``dv/protocol/share.m``, which ``make model`` runs under rumur
outside CI. The model has a coordinator and two members, each member joined
to the coordinator by one channel in each direction that keeps order and can
lose any frame. The checker explores every order of the events listed below,
and it stops with an error at a message that a state does not expect, at a
grant below the floor and at a grant issued to a socket in a quiet time.

.. list-table:: Sizes of the model
   :header-rows: 1

   * - Quantity
     - In the model
   * - ``F``
     - 1 at every block
   * - ``P``
     - 2 (the socket count times ``F``) or 3
   * - ``W``
     - 1 at socket 0, 2 at socket 1
   * - ``D``
     - 3 at both sockets, so each wants 2
   * - ``S``, ``H``, ``C_s``, targets and grant values
     - 1 to 3
   * - ``SEQ``
     - 2 bits
   * - Unanswered grants at which a socket leaves ``CONTACT``
     - 2
   * - Frames in flight
     - at most one in each direction per member

.. list-table:: Properties
   :header-rows: 1

   * - Property
     - Checked in
   * - The sum of every member's ``H`` is within ``SHARE_HELD_P``, and
       during a start quiet time within the held ``P`` of the moment the
       coordinator restarted
     - every state
   * - The sum of ``C_s`` is within ``SHARE_HELD_P``
     - every state outside the start quiet time
   * - ``C_s`` is at least ``H_s``, the pending value and the value of every
       grant in flight to ``s``
     - every state outside the start quiet time
   * - Once losses, resets, disables and writes of ``P`` stop, a state can
       be reached in which every socket is in ``CONTACT`` at both ends, each
       member's ``S`` is its target for the present ``P`` and
       ``C_s = S``
     - every state of the progress run (rumur's ``liveness``)

The last property is rumur's liveness check: from every state reached, some
run must lead to such a state. It finds a deadlock and a state from which
the shares can no longer converge, but not a schedule that starves a socket
for ever while another schedule would converge, because the model has no
fairness.

To keep each run under five minutes the events are split over three runs:

.. list-table:: Runs of ``make model``
   :header-rows: 1

   * - Run
     - Events left out
   * - ``safety-restart``
     - writes of ``P`` (``P`` is 3 throughout)
   * - ``safety-p-writes``
     - coordinator resets and disables
   * - ``progress``
     - writes of ``P`` and coordinator resets and disables

Beside them ``make model`` runs eight fault runs, each with a deliberate
protocol fault that a property must catch, so that a check that has gone
blind fails ``make model``: a retry under the same number
(``fault-retry-same-seq``, design review S-2, with two reports in flight per
member), a quiet time or a start quiet time that does not wait for the
member's fall (``fault-quiet-no-fall``, S-4, and ``fault-start-no-fall``,
S-3), a limit of 4 unanswered grants at 2 bits (``fault-seq-alias``), and
the rules as written that the counterexamples below break.

Time is not modelled. Every event can happen in any state in which the rules
allow it, which covers every setting of ``T``, ``SHARE_EPOCH``,
``SHARE_RETRY`` and ``SHARE_LOSS`` and every latency, with two exceptions
that stand for the timing rules:

- The quiet time of a socket ends only once no grant to it is in flight and
  its member's contact timer is stopped. The quiet time is counted from the
  last beat of the last grant sent. That grant has arrived or been lost
  within one period, the member's timer, restarted at the latest by that
  grant with the same ``T``, runs out ``T`` periods after it arrived, and
  the pass that applies the fall ends within the next period. The quiet time
  therefore cannot end in any other state, and the model lets it end as soon
  as this holds, the earliest that the rules allow.
- The start quiet time ends only once the same holds for every socket,
  because ``T`` of any earlier grant is at most 63.

These are the decisions that the model takes:

- The eight-unanswered rule keeps the last answered grant, the seven sent
  after it and the eighth, counted but not sent, apart among the 16 numbers,
  and the probes of the fix below take a tenth. At 2 bits the model leaves
  contact at 2 unanswered grants and sends the second, because otherwise no
  retry would ever be sent, so that the last answered grant, the two sent
  and the probe number take the four numbers. A fault run with a limit of
  4 must find an alias.
- Numbers are held relative to the newest grant of each socket. A
  coordinator restart moves every socket's numbers by any amount, because
  the count of grants issued before it can be any.
- A second grant to a member is issued only once the first has arrived or
  been lost, as if the link held it back. A grant that replaces a waiting
  one in its slot is a loss of the waiting one, which the model covers.
- Reports have no latency bound, because back-pressure can hold a frame
  whose fields are already taken for any time. A report can be sent at any
  time, which covers epoch reports, answers and their merging, and its
  fields are those of that moment.
- ``H`` is ``S``: the allocation pass is taken to apply ``S`` at once. The
  pass that applies a fall is part of the quiet-time rule above.
- A member reset and a member disable are one event: ``S = F``, no grant
  applied, timer stopped. The silence of a disabled member is a loss of its
  frames, and its budget at ``F`` is the platform's consent.
- A coordinator reset and a disable with its enable are one event: every
  socket in ``START`` with ``C_s = F`` and ``P`` kept. A reset's ``P`` is a
  write of ``P`` before it.
- The fill uses the members' demands directly, and they do not change. A
  stale ``D`` changes only the targets, and no safety property rests on the
  targets.
- The decrease and probe sweep of an epoch is one event, because each of its
  operations reads and writes only its own socket's entry. Every raise is an
  event of its own, with reports between.
- Socket 0's loopback is a channel like the others. No loss and no delay is
  one of its behaviours.

The model leaves out unequal floors and the floor-mismatch event, changes of
``W``, ``D`` and ``T``, the events and interrupts, the frame format, the CRC
and the drop rules (a dropped frame is a loss), the socket-count strap, more
than two members, and the timing figures of the architecture. The
coordinator's table changes by one read-modify-write per cycle, so every
event of the model is one such operation, and no cycle-by-cycle model of a
table pipeline is needed.

The model found four sequences that break the rules as written above, the
first three before the fix of the fourth was in. It checks the rules with
the fix of each. At the model's sizes the fix of the fourth alone also
prevents the first three, so ``fault-probe-new-number`` leaves out that fix
alone, and each of the other three fault runs leaves out its own fix as well
as that one. Each sequence is to be replayed by a top-level test. ``P``,
``F`` and the values are those of the model.

.. list-table:: Counterexamples
   :header-rows: 1

   * - Fault run
     - Sequence
     - Fix checked by the model
   * - ``fault-out-answer-hold``
     - Socket 0 is raised to 2 and its member applies the grant. Its report
       (``H`` = 2, answering that grant) is held on the link. The member's
       timer runs out, the coordinator's loss time passes, and socket 0 is
       reclaimed (``C_0 = 1``, ``OUT``) before its first probe. ``P`` is
       written to 2. The held report answers the newest grant and sets
       ``C_0 = 2``, so the sum of ``C`` is 3 against a held ``P`` of 2.
     - In ``OUT`` an answer leaves ``C_s`` as it is and only returns the
       socket to ``CONTACT``, as any other report in ``OUT`` does.
   * - ``fault-fall-keeps-ack``
     - Member 0 applies grants 1 and 2, and its report answering 1 is held
       on the link. Its timer runs out. The coordinator restarts, numbers
       its grants from 0 again, and its first probe to socket 0 (number 1)
       is lost, so the held report answers it and socket 0 is back in
       ``CONTACT``. Member 0 reports with ``SEQ`` 2, the grant from before
       the restart. The next epoch raises socket 0 to 2 with number 2, which
       that report answers: ``C_0 = 1`` while the grant of 2 is in flight.
       A member reset before it arrives lets the member apply it, and
       socket 1 can be raised to 2.
     - At its fall the member also clears its applied bit, so that no report
       it sends afterwards names a grant from before the fall.
   * - ``fault-first-report-returns``
     - Member 0 sends a report that the link holds, and its timer runs out.
       The coordinator restarts, and after the start quiet time member 0
       applies one probe and the next two are lost. The held report's number
       equals the newest probe's, so socket 0 returns to ``CONTACT`` with no
       unanswered grant while its member's last grant is two behind. The
       member reports that grant, socket 0 is raised to 2, the member
       applies the raise, its retry goes out and socket 0 leaves contact at
       two unanswered grants. The report, now four grants behind, names the
       newest number and is taken as an answer: ``C_0 = 1`` while the member
       holds 2.
     - The first report taken from a socket after its reclaim, or after the
       start quiet time, does not return it to ``CONTACT``, because it can
       be older than the member's fall.
   * - ``fault-probe-new-number``
     - Socket 0 is ``OUT`` and probed every epoch. Its member applies probe
       1, probe 2 is lost, and the member reports probe 1 while probe 3 is
       on its way, then applies probe 3. Probes 4 and 5 are lost. Probe 5
       takes probe 1's number, so the report answers it and socket 0 returns
       to ``CONTACT`` with no unanswered grant while its member's last grant
       is two behind. The member reports probe 3, socket 0 is raised to 2,
       the member applies the raise, its retry goes out and socket 0 leaves
       contact at two unanswered grants. The report of probe 3, now four
       behind, is taken as an answer: ``C_0 = 1`` while the member holds 2.
     - Every probe of one ``OUT`` spell carries the same number, the one
       after the newest grant before the reclaim, so that a report that
       names it was sent after a probe arrived. Numbers advance again from
       the first grant after the socket returns.

With 4-bit numbers the third and fourth sequences need the member's last
grant to be at least eight behind when the socket returns, which takes eight
or more probes lost in a row while the member's timer keeps running, so a
``T`` longer than eight epochs.

Event log and snapshots
-----------------------

Units report events to a log of 128 entries that software reads through the
event log region. Every event source has a holding register of one entry, and
an arbiter moves one held event per cycle through a move register into the
log. A resonance-set event also copies the bin averages of its site into a
slot of the snapshot memory, which software reads and then releases.

Event sources
~~~~~~~~~~~~~

Each source has a number ``k`` that sets its place in the arbiter order. With
``S = NUM_SITES``, the sources are as follows. An event enters its holding
register at the edge named in the last column, and its ``TIME`` is the
timestamp of the cycle that this edge ends.

.. list-table::
   :header-rows: 1

   * - ``k``
     - ``TYPE``
     - ``INDEX``
     - ``DATA``
     - Enters its holding register at
   * - ``s``, for site ``s``
     - 1 ``SENSE_FAULT``
     - ``s``
     - [0] missing condition, [1] stuck condition
     - the edge at which site ``s`` enters fault
   * - ``S + d``, for domain ``d``
     - 2 ``DROOP_ESCALATE``
     - ``d``
     - 0
     - the edge of each escalation event of domain ``d`` (see
       `Domain levels`_)
   * - ``S + 8 + s``
     - 3 ``RES_SET``
     - ``s``
     - [7:0] ``SLOT``, [8] ``NO_SNAPSHOT``, written when the entry enters
       the log
     - the edge that ends the cycle of the set pulse of site ``s`` (see
       `Flags`_)
   * - ``2S + 8 + s``
     - 4 ``RES_CLEAR``
     - ``s``
     - 0
     - the edge that ends the cycle of the clear pulse of site ``s``
   * - ``3S + 8``
     - 5 ``SWEEP_DONE``
     - swept site
     - peak power word of the sweep
     - the edge that ends the cycle of the sweep-done pulse
   * - ``3S + 9 + d``
     - 6 ``DVFS_FAULT``
     - ``d``
     - [2:0] fault cause
     - one edge after ``DVFS_FAULT`` bit ``d`` is set
   * - ``3S + 17``
     - 7 ``DVFS_STRAY``
     - 0
     - 0
     - an edge at which ``DVFS_STRAY`` counts, once however many responses
       it counts
   * - ``3S + 18``
     - 8 ``LIMIT``
     - 0
     - the limit that now binds
     - the edge that ends the cycle of the limit event (see `Budget`_)
   * - ``3S + 19``
     - 9 ``THERMAL``
     - 0
     - [7:0] hot domains, [8] trip, as they are after the change
     - the edge that ends the cycle of the thermal event (see
       `Temperature and trip`_)
   * - ``3S + 20``
     - 10 ``LDO_FAULT``
     - core
     - 0
     - the edge that loads the core from the pending mask (see
       `LDO faults`_)
   * - ``3S + 21``
     - 11 ``PHASE_LOCK``
     - site
     - [7:0] bin ``j``, [8] 1 for lock gained, 0 for lock lost
     - the edge that loads the event from the pending bits (see
       `Lock events`_)
   * - ``3S + 22``
     - 12 ``SHARE``
     - socket
     - [2:0] kind (see `Events and interrupts`_)
     - the edge that loads the event from the pending bits

There are ``NUM_SOURCES = 3S + 23`` sources. The interrupt status bit of an
event (see `Interrupts`_) is set at the edge at which the event enters its
holding register, or at which it is dropped because that register is full,
except for the bits below.

.. list-table::
   :header-rows: 1

   * - Bit
     - Set at
   * - ``DVFS_FAULT``
     - one edge before its ``DVFS_FAULT`` event enters
   * - ``LDO_FAULT``
     - the fault edge of the core (see `LDO faults`_)
   * - ``PHASE_LOST``
     - the edge at which the tracker loses lock (see `Lock events`_)
   * - ``SHARE_CONTACT``
     - the edge at which the member's contact timer reaches 0
       (``MEMBER_LOST``) or a socket of the coordinator leaves ``CONTACT``
       (``SOCKET_LEFT``)
   * - ``SHARE_FLOOR``
     - the edge at which the coordinator takes a report that raises
       ``FLOOR_MISMATCH``

Entry format
~~~~~~~~~~~~

An entry is 64 bits. ``LOG_DATA_LO`` shows bits [31:0] and ``LOG_DATA_HI``
bits [63:32].

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - [15:0]
     - ``DATA``
     - as in the source table
   * - [23:16]
     - ``INDEX``
     - site, domain or core
   * - [31:24]
     - ``TYPE``
     - event type, never 0 in an entry
   * - [63:32]
     - ``TIME``
     - bits [31:0] of the timestamp of the cycle that ends with the edge at
       which the event entered its holding register

Moving events into the log
~~~~~~~~~~~~~~~~~~~~~~~~~~

The following happens at every rising edge outside reset, using the state
before the edge.

1. *Log.* The move register, when full, passes its entry to the log, except
   at the edge that ends the first access cycle of a ``LOG_DATA_LO`` read,
   where it keeps the entry. An entry that reaches a log of 128 entries is
   dropped. Otherwise it is appended, ``IRQ_STATUS.LOG`` is set, and for a
   ``RES_SET`` entry a slot is taken as described below.
2. *Arbiter.* When the move register is empty or passes its entry on at this
   edge, the arbiter takes the first full holding register in the order
   ``P, P + 1, ..., NUM_SOURCES - 1, 0, ..., P - 1`` into the move register
   and sets ``P`` to one past that source, wrapping to 0. ``P`` is 0 after
   reset.
3. *Holding registers.* A source with an event at this edge loads its holding
   register when the register is empty or the arbiter takes it at this edge.
   Otherwise the event is dropped.

An event therefore reaches the log two edges after it enters its holding
register at the earliest, and the order of the log is the order in which the
arbiter took the events, not the order of ``TIME``.

Every dropped event is counted in ``LOG_DROP`` and sets
``IRQ_STATUS.LOG_DROP`` one edge after it is dropped. All the events dropped
at one edge count, so ``LOG_DROP`` can rise by more than one at an edge.

Reading the log
~~~~~~~~~~~~~~~

A read of ``LOG_DATA_LO`` returns bits [31:0] of the oldest entry and removes
the entry at the edge that ends its first access cycle. At the same edge
``LOG_DATA_HI`` takes the entry's ``TIME``, so you read ``LOG_DATA_LO`` first
and then ``LOG_DATA_HI`` for a coherent 64-bit entry. A read of an empty log
returns 0 (``TYPE`` 0), removes nothing and sets ``LOG_DATA_HI`` to 0. Reads
of ``LOG_DATA_LO`` take one wait state, as other registers do. ``LOG_COUNT``
gives the number of entries.

Snapshot slots
~~~~~~~~~~~~~~

The snapshot memory has 256 words of 32 bits. A slot is ``W = ceil(NUM_BINS /
2)`` words and there are ``SLOTS = floor(256 / W)`` slots, so 64 slots of 4
words in the default build, 256 of 1 at ``NUM_BINS = 2`` and 32 of 8 at
``NUM_BINS = 16``. Slot ``n`` holds words ``n * W`` to ``n * W + W - 1``, and
word ``w`` of a slot holds the average of bin ``2w`` in bits [15:0] and of bin
``2w + 1`` in bits [31:16] (0 beyond the last bin), as the detection unit
gives them.

Slots are taken in circular order from an allocation pointer and released in
the same order at a release pointer, both 0 after reset. When a ``RES_SET``
entry is appended to the log and, before that edge, fewer than ``SLOTS``
slots are reserved and fewer than ``NUM_SITES`` copies are queued, the slot
at the allocation pointer is reserved, its number is written to ``SLOT``, the
pointer advances and a copy of the site's averages is queued. Otherwise the
entry is appended with ``NO_SNAPSHOT`` set and ``SLOT`` 0, ``LOG_NO_SNAPSHOT``
counts it, and ``IRQ_STATUS.NO_SNAPSHOT`` is set, all at the edge of the
append.

Copies run in the order they were queued. At every edge at which the copy
queue is not empty (as it was before the edge), the oldest copy writes its
next word, starting with word 0, and a copy leaves the queue at the edge that
writes its last word. A copy queued at edge ``T`` therefore writes its first
word at ``T + 1`` at the earliest. A word takes the averages as they are in
the cycle before the edge that writes it. Snapshot reads never hold a copy
back.

Every snapshot holds the averages of the round that raised its set event, at
every supported size and whatever the other sources, the log and the APB do.
The copies of a round always end before the next round moves an average. Let
``H`` be the edge at which the set events of a round enter their holding
registers, the edge of cycle ``w + 5 + NUM_BINS`` (see `Flags`_).

- Consecutive blocks end at least ``N * R`` cycles apart, with ``N`` and ``R``
  of the later block, which is at least 256 cycles. No average of the next
  round moves before edge ``H + 256 - 3 - 2 * NUM_BINS``, which is ``H + 221``
  at 16 bins, and a word written at that edge still takes the old averages.
- The copies of earlier rounds have ended by ``H``, so the copy queue is empty
  there.
- The arbiter takes each of the other ``2S + 23`` sources at most once before
  it takes the last ``RES_SET`` entry of the round, because its pointer
  reaches every held ``RES_SET`` source before it comes back to a source it
  has passed.
- A ``LOG_DATA_LO`` read holds the move register at one edge, and such reads
  are at least three edges apart, so the move register passes an entry on at
  two of any three edges at least. An entry that reaches a full log is
  dropped and queues no copy.
- A copy word is written at every edge while a copy is queued.

Counting an entry that the move register holds at ``H`` as the first, the
``n``-th entry to leave the move register after ``H`` is appended by edge
``H + ceil(3 * n / 2)``. The first ``RES_SET`` entry of the round is at most
the ``2S + 25``-th and the last at most the ``3S + 24``-th, and each copy
writes ``W`` words. The last copy of a round therefore ends by edge
``H + D`` with

``D = max(3 * S + 38 + S * W, ceil((9 * S + 72) / 2) + W)``

which is 214 edges at 16 sites of 16 bins, 7 edges before the first average
can move, and less than ``253 - 2 * NUM_BINS`` at every supported size. The
first term is the last copy when all ``S`` set events wait behind every other
source and the copies run back to back, and the second the copy of the last
``RES_SET`` entry taken.

A slot stays reserved after the entry that names it leaves the log. You
release it by writing its number to ``SNAP_RELEASE``. The write is legal only
when it names the slot at the release pointer, which ``SNAP_RELEASE`` reads
back, and the entry naming that slot has already been read from
``LOG_DATA_LO``. Any other release, including one with no slot reserved,
completes with ``PSLVERR`` and changes nothing. A legal release advances the
release pointer, and the slot can be taken again from the next edge on.

Reading a snapshot
~~~~~~~~~~~~~~~~~~

Word ``a`` of the snapshot memory reads at offset ``0x400 + 4 a`` of the
event log region for ``a < SLOTS * W``. Copy writes come before reads. The
memory is read at the first edge, starting with the one that ends the read's
first access cycle, at which no copy word is written. ``o_pready`` is high in
the cycle after that edge, with the word as it stands after every earlier
write. A snapshot read thus has one wait state when no copy is running, and
one more for each copy word written from the end of its first access cycle
on.

Reset
~~~~~

Reset empties the log, the holding registers, the move register and the copy
queue, frees every slot and clears the counters. The events it discards are
not counted in ``LOG_DROP``, and neither are drops at the last edge before
reset, which would have counted at the first reset edge.

The snapshot memory is not cleared. No word is written at an edge at which
``i_rst_n`` is low, so a copy that is running when reset is asserted stops
after the words it wrote before that edge, and the rest of its slot keeps its
old contents. A word that has not been written since power-up reads an
undefined value.

Registers
---------

APB4 transfers
~~~~~~~~~~~~~~

A write completes in its first access cycle with ``o_pready`` high (no wait
state). A read has exactly one wait state: ``o_pready`` is low in its first
access cycle and high in the second, with ``o_prdata``. The only exceptions are
a read of a snapshot word, which also waits while copies are written (see
`Reading a snapshot`_), and a transfer held over the release of a reset (see
`APB access around reset`_). ``o_prdata`` is 0 when
``o_pready`` is low or ``o_pslverr`` is high. A write takes effect at the edge
that completes it. A read returns the value in the cycle of its first access
cycle.

A transfer completes with ``o_pslverr`` high and changes nothing when:

- the address is not mapped (this includes every reserved region and array
  entries beyond the build's sizes);
- it writes a read-only register;
- it writes with ``i_pstrb`` other than ``4'b1111``;
- it writes an illegal encoding, as the register tables and the sections of
  the units state;
- it writes the VF table or ``VF_COMMIT`` while the sequencers are not disabled;
- it writes 1 to ``VF_COMMIT`` while the VF table is not non-decreasing in both
  VID and ratio from level 0 to level 7 (an illegal encoding);
- it writes a spectrum-group register, or ``COMMIT`` with bit 0 set, while the
  spectrum group is pending;
- it writes ``SNAP_RELEASE`` with a slot that cannot be released (see
  `Snapshot slots`_).

A write is judged in its setup cycle, from the address, data and state of that
cycle, and a read in its first access cycle.

Unused bits read as 0 and ignore writes.

Access types
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Type
     - Behaviour
   * - RW
     - Read and write. Takes effect when written.
   * - SH
     - Shadowed, loop group. A write goes to the shadow copy, and a read returns
       the shadow. The active copy takes the shadow at the apply after
       ``COMMIT.LOOP``.
   * - VF
     - Shadowed, VF table. As SH, applied after ``VF_COMMIT``.
   * - RO
     - Read only.
   * - W1C
     - Sticky status. Set by hardware, cleared by writing 1. A hardware set in
       the same cycle as a clear wins.
   * - CNT
     - Saturating counter. Any write sets it to the number of events in that
       same cycle.
   * - CMD
     - Writing 1 requests the action and the bit reads 1 until it is done.
       Writing 0 has no effect.
   * - REL
     - Release. A write names the snapshot slot to free, and a read returns
       the slot that the next release must name.

Commit groups
~~~~~~~~~~~~~

Writing 1 to ``COMMIT.LOOP`` marks the loop group pending. At the next period
strobe edge every SH register is copied from its shadow to its active copy and
``COMMIT.LOOP`` reads 0 again. A commit whose write completes at a strobe edge
is applied at the following strobe. A write to an SH register at the apply edge
reaches only the shadow.

Writing 1 to ``VF_COMMIT`` while the sequencers are disabled marks the VF table
pending, and it is applied at the next period strobe edge in the same way.
While it is pending, a sequencer does not start even if ``ENABLE`` is set. The
active VF table can therefore change only while no command is outstanding and
no sequencer is running.

Interrupts
~~~~~~~~~~

``IRQ_STATUS`` bits are W1C. ``o_irq`` is high while any bit of
``IRQ_STATUS & IRQ_ENABLE`` is set, from the cycle the bit reads 1. The edge
at which a bit of a logged event is set is given in `Event sources`_.

.. list-table::
   :header-rows: 1

   * - Bit
     - Name
     - Set when
   * - 0
     - ``SENSE_FAULT``
     - a site enters fault
   * - 1
     - ``DVFS_FAULT``
     - a domain enters fault
   * - 2
     - ``DROOP_ESCALATE``
     - a domain reaches level 3 by escalation
   * - 3
     - ``PERIOD``
     - an allocation pass ends
   * - 4
     - ``RESONANCE``
     - the resonance flag of a site sets
   * - 5
     - ``SWEEP_DONE``
     - a sweep ends
   * - 6
     - ``THERMAL``
     - a thermal event: the trip or a hot-domain bit changes
   * - 7
     - ``LIMIT``
     - a limit event: the binding limit of the capping unit changes
   * - 8
     - ``LOG``
     - an entry enters the event log
   * - 9
     - ``LOG_DROP``
     - one edge after an event is dropped
   * - 10
     - ``NO_SNAPSHOT``
     - a ``RES_SET`` entry enters the log without a snapshot
   * - 11
     - ``LDO_FAULT``
     - the fault edge of a core (see `LDO faults`_)
   * - 12
     - ``PHASE_LOST``
     - a tracker loses lock (see `Lock events`_)
   * - 13
     - ``SHARE_CONTACT``
     - the member loses contact, or the coordinator's socket leaves contact
       (see `Budget sharing between sockets`_)
   * - 14
     - ``SHARE_FLOOR``
     - a report's floor differs from the coordinator's

Requests that meet
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - Hardware set and W1C write of one bit in one cycle
     - The bit stays set.
   * - Two events for one status bit in one cycle
     - The bit is set once.
   * - ``COMMIT.LOOP`` or ``VF_COMMIT`` written at a strobe edge
     - Applied at the next strobe.
   * - SH or VF register written at the apply edge
     - The shadow takes the write, the active copy the old shadow.
   * - ``COMMIT.LOOP`` written while pending
     - No effect, no error.
   * - ``ENABLE`` set while the VF table is pending
     - Accepted. The sequencers start after the apply.
   * - Response with ``rsp_error`` to a domain in fault
     - Discarded and counted in ``DVFS_STRAY``. The fault, ``CAUSE``, the
       interrupt status and the log keep the first fault.
   * - CNT written in the cycle of an event
     - The counter reads the number of events of that cycle.
   * - Response on both ports of a domain in one cycle
     - Each is taken by its own rule. At most one can complete a command.
   * - ``COMMIT`` written with bit 0 set while the spectrum group is pending
     - ``PSLVERR``. Bit 1 of the same write is not taken either.
   * - ``COMMIT`` written with both bits set while nothing is pending
     - Both groups are committed.
   * - Event at a source whose holding register the arbiter takes at the same
       edge
     - The holding register takes the new event, and nothing is dropped.
   * - Escalation event of domain ``d`` while ``DROOP_ESC_STATUS`` bit ``d``
       is still set
     - A new ``DROOP_ESCALATE`` log event is raised and
       ``IRQ_STATUS.DROOP_ESCALATE`` is set. Bit ``d`` stays set.
   * - Event at a source whose holding register is full and is not taken at
       the same edge
     - The new event is dropped and counted in ``LOG_DROP``. The held event
       keeps its ``DATA`` and ``TIME``.
   * - Events at several sources at one edge
     - Each enters its own holding register. The arbiter order decides the
       order in the log.
   * - ``LOG_DATA_LO`` read at the edge at which the move register holds an
       entry
     - The read returns and removes the oldest entry before the edge, and the
       held entry enters the log at a later edge.
   * - ``RES_SET`` entry that reaches a full log
     - Dropped and counted in ``LOG_DROP`` only. It takes no slot and queues
       no copy, does not count in ``LOG_NO_SNAPSHOT``, and sets neither
       ``IRQ_STATUS.LOG`` nor ``IRQ_STATUS.NO_SNAPSHOT``.
   * - ``LOG_DATA_LO`` read of an empty log
     - Returns 0, removes nothing, ``LOG_DATA_HI`` reads 0.
   * - ``RES_SET`` entry appended at the edge of a legal ``SNAP_RELEASE`` while
       every slot is reserved
     - The entry has no snapshot. The released slot can be taken from the next
       edge on.
   * - ``SNAP_RELEASE`` of a slot whose copy is still being written
     - Legal once its entry has been read. The copy finishes, and a later
       copy into the same slot comes after it.
   * - Snapshot read at an edge at which a copy word is written
     - The write goes first, and the read waits.
   * - ``LOG_DROP`` or ``LOG_NO_SNAPSHOT`` written at an edge that counts
     - The counter reads the number counted at that edge.

Register map
~~~~~~~~~~~~

Address bits [15:12] select a region. Regions 0xE and 0xF are reserved.

Global region, 0x0000
^^^^^^^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Type
     - Fields (bits, reset)
   * - 0x000
     - ``ID``
     - RO
     - [31:0] 0x574B5043
   * - 0x004
     - ``BUILD``
     - RO
     - [7:0] NUM_CORES, [15:8] NUM_SITES, [23:16] NUM_BINS;
       [27:24] ``MINOR`` 3; [31:28] ``MAJOR`` 1
   * - 0x008
     - ``IRQ_STATUS``
     - W1C
     - [14:0] as above, 0
   * - 0x00C
     - ``IRQ_ENABLE``
     - RW
     - [14:0], 0
   * - 0x010
     - ``COMMIT``
     - CMD
     - [0] ``SPECTRUM``, reads 1 while the spectrum group is pending;
       [1] ``LOOP``, reads 1 while the loop group is pending
   * - 0x018
     - ``TIMESTAMP_LO``
     - RO
     - [31:0]. A read also copies bits [63:32] to ``TIMESTAMP_HI``.
   * - 0x01C
     - ``TIMESTAMP_HI``
     - RO
     - [31:0] the copy made by the last ``TIMESTAMP_LO`` read, 0
   * - 0x020
     - ``THERMAL``
     - RO
     - [0] synchronized ``i_therm_trip``

``BUILD`` tells software which design it runs on. Its lower three bytes give
the build's sizes, and ``MAJOR`` and ``MINOR`` give the release of this
specification that the design implements, so this release reads 0x13 in
``BUILD[31:24]`` (release 1.3). Both are constants of the design and do not
depend on the build.

Sense region, 0x1000
^^^^^^^^^^^^^^^^^^^^

Site ``s`` has a block at 0x1000 + 32 s.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Type
     - Fields (bits, reset)
   * - 0x000 + 32 s
     - ``SITE_CTRL``
     - RW
     - [0] ``ENABLE`` 0; [6:4] ``HOME`` domain 0
   * - 0x004 + 32 s
     - ``SITE_CAL``
     - RW
     - [10:0] ``OFFSET`` signed 0; [29:16] ``GAIN`` 0x1000
   * - 0x008 + 32 s
     - ``SITE_THRESH``
     - RW
     - [11:0] ``THRESH1`` 0; [27:16] ``THRESH2`` 0
   * - 0x00C + 32 s
     - ``SITE_HYST``
     - RW
     - [11:0] ``HYST1`` 0; [27:16] ``HYST2`` 0
   * - 0x010 + 32 s
     - ``SITE_STATUS``
     - RO
     - [1:0] site level; [2] in fault; [15:4] the site's spectrum input
       (see `Spectrum input`_) in the cycle the read samples
   * - 0x800
     - ``FAULT_MISS_LIMIT``
     - RW
     - [15:0] 0
   * - 0x804
     - ``FAULT_STUCK_LIMIT``
     - RW
     - [15:0] 0
   * - 0x808
     - ``FAULT_GOOD_LIMIT``
     - RW
     - [15:0] 0
   * - 0x810
     - ``FAULT_MISS_STATUS``
     - W1C
     - [NUM_SITES-1:0] 0
   * - 0x814
     - ``FAULT_STUCK_STATUS``
     - W1C
     - [NUM_SITES-1:0] 0
   * - 0x818
     - ``FAULT_LIVE``
     - RO
     - [NUM_SITES-1:0] site in fault

Droop region, 0x2000
^^^^^^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Type
     - Fields (bits, reset)
   * - 0x000 + 4 s
     - ``SITE_MASK``
     - RW
     - [7:0] domains of site ``s``, 0
   * - 0x100
     - ``DROOP_ESC_TIME``
     - RW
     - [15:0] cycles, 0 (no escalation)
   * - 0x104
     - ``DROOP_HOLD_TIME``
     - RW
     - [15:0] cycles, 0
   * - 0x108
     - ``DROOP_LEVEL``
     - RO
     - [2d+1:2d] level of domain ``d``
   * - 0x10C
     - ``DROOP_ESC_STATUS``
     - W1C
     - [7:0] 0

Spectrum region, 0x3000
^^^^^^^^^^^^^^^^^^^^^^^

Type SS is shadowed in the spectrum group: a write goes to the shadow and a
read returns it, and the active copy takes the shadow at the apply after
``COMMIT.SPECTRUM``. Bin ``b`` of site ``s`` is entry ``i = 16 s + b``, and
the entries and ``WIDE_POWER`` offsets of sites and bins that the build does
not have are unmapped.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Type
     - Fields (bits, reset)
   * - 0x000
     - ``SPEC_CTRL``
     - SS
     - [3:0] ``BLOCK_LOG`` 10; [4] ``WINDOW`` 0; [14:8] ``DECIM`` 4. A
       ``BLOCK_LOG`` outside 6 to 12 or a ``DECIM`` that is odd or outside 4
       to 64 is an illegal encoding.
   * - 0x004
     - ``SPEC_STATUS``
     - RO
     - [0] group pending; [15:8] settings tag in force
   * - 0x008
     - ``SPEC_ACTIVE``
     - RO
     - the active ``SPEC_CTRL``
   * - 0x00C
     - ``BLOCK_COUNT``
     - RO
     - [31:0] blocks ended since reset, 0
   * - 0x400 + 4 i
     - ``BIN_WORD``
     - SS
     - [23:0] ``WORD`` 0; [31] ``ENABLE`` 0
   * - 0x800 + 4 i
     - ``BIN_POWER``
     - RO
     - [15:0] power word of the last result; [23:16] its tag; [24] ``OK``;
       [25] a result has arrived since reset. 0 after reset.
   * - 0xC00 + 4 s
     - ``WIDE_POWER``
     - RO
     - [15:0] wideband power word of the last block; [23:16] its tag;
       [24] block valid; [25] a result has arrived. 0 after reset.

Detection region, 0x4000
^^^^^^^^^^^^^^^^^^^^^^^^

Bin ``b`` of site ``s`` is entry ``i = 16 s + b``. Thresholds and the floor
are signed power words.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Type
     - Fields (bits, reset)
   * - 0x000
     - ``RES_CTRL``
     - RW
     - [2:0] ``SHIFT`` 2
   * - 0x004
     - ``RES_SET``
     - RW
     - [15:0] ``SET_THRESH`` 0x7FFF; [23:16] ``SET_COUNT`` 4
   * - 0x008
     - ``RES_CLEAR``
     - RW
     - [15:0] ``CLEAR_THRESH`` 0x8000; [23:16] ``CLEAR_COUNT`` 4
   * - 0x00C
     - ``RES_FLAGS``
     - RO
     - [``NUM_SITES`` - 1:0] site flags, 0
   * - 0x010
     - ``SWEEP_CTRL``
     - RW
     - [3:0] ``SITE`` 0; [7:4] ``BIN`` 0; [15:8] ``DWELL`` 1. A ``SITE`` or
       ``BIN`` past the build's sizes is an illegal encoding. Refused while a
       sweep runs.
   * - 0x014
     - ``SWEEP_START``
     - RW
     - [23:0] first word, 0. Refused while a sweep runs.
   * - 0x018
     - ``SWEEP_STEP``
     - RW
     - [23:0] step, 0. Refused while a sweep runs.
   * - 0x01C
     - ``SWEEP_COUNT``
     - RW
     - [11:0] number of words, 1. Refused while a sweep runs.
   * - 0x020
     - ``SWEEP_CMD``
     - CMD
     - [0] ``START``
   * - 0x024
     - ``SWEEP_PEAK_WORD``
     - RO
     - [23:0] word of the peak, 0
   * - 0x028
     - ``SWEEP_PEAK_POWER``
     - RO
     - [15:0] power of the peak, 0x8000
   * - 0x02C
     - ``RES_FLOOR``
     - RW
     - [15:0] ``FLOOR`` 0x0A00
   * - 0x100 + 4 s
     - ``RES_BIN_FLAGS``
     - RO
     - [``NUM_BINS`` - 1:0] bin flags of site ``s``, 0
   * - 0x400 + 4 i
     - ``RES_AVG``
     - RO
     - [15:0] average of the bin, 0; [16] its flag, 0

Damping region, 0x5000
^^^^^^^^^^^^^^^^^^^^^^

Set ``t`` of domain ``d`` (``t`` is 0 for normal and 1 for tight) is at
``0x100 + 32 d + 16 t``.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Type
     - Fields (bits, reset)
   * - 0x000
     - ``DAMP_CTRL``
     - RW
     - [7:0] ``ENABLE`` per domain, 0
   * - 0x004
     - ``DAMP_PULSE``
     - RW
     - [7:0] ``LENGTH`` 16; [15:8] ``LENGTH_SPREAD`` 0x0F; [23:16]
       ``DELAY_SPREAD`` 0x3F
   * - 0x008
     - ``DAMP_TIGHT``
     - RO
     - [7:0] domain uses its tight set
   * - 0x100 + 32 d + 16 t
     - ``DAMP_RATE``
     - RW
     - [9:0] main rate ``r`` 1023; [25:16] peak rate ``p`` 1023
   * - 0x104 + 32 d + 16 t
     - ``DAMP_MAIN_DEPTH``
     - RW
     - [19:0] ``b``, 0xFFFFF
   * - 0x108 + 32 d + 16 t
     - ``DAMP_PEAK_DEPTH``
     - RW
     - [19:0] ``M``, 0xFFFFF

Telemetry region, 0x6000
^^^^^^^^^^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Type
     - Fields (bits, reset)
   * - 0x000
     - ``TELEM_WEIGHT``
     - SH
     - [3:0] ``WEIGHT_0`` 1; [7:4] ``WEIGHT_1`` 1; [11:8] ``WEIGHT_2`` 1;
       [15:12] ``WEIGHT_3`` 1
   * - 0x004
     - ``TELEM_WINDOW``
     - SH
     - [4:0] ``SHORT`` 0; [12:8] ``LONG`` 20; [20:16] ``CURRENT`` 0
   * - 0x008
     - ``THERM_CTRL``
     - RW
     - [7:0] ``ENABLE`` per domain, 0
   * - 0x00C
     - ``THERM_LIMIT``
     - RW
     - [9:0] ``TRIP_TEMP`` 1023; [25:16] ``HYST`` 0
   * - 0x010
     - ``THERM_STATUS``
     - RO
     - [7:0] hot flags; [8] trip
   * - 0x014
     - ``TELEM_PERIODS``
     - RO
     - [31:0] periods closed since reset, wrapping
   * - 0x018
     - ``ENERGY_LO``
     - RO
     - [31:0] ``ENERGY`` [31:0]. A read also copies ``ENERGY`` [63:32] to
       ``ENERGY_HI``.
   * - 0x01C
     - ``ENERGY_HI``
     - RO
     - [31:0] the copy made by the last ``ENERGY_LO`` read, 0
   * - 0x020
     - ``PERIOD_ENERGY``
     - RO
     - [31:0] ``E`` of the last period
   * - 0x024
     - ``PERIOD_CURRENT``
     - RO
     - [31:0] ``J`` of the last period
   * - 0x028
     - ``POWER_SHORT``
     - RO
     - [31:0] short-window power average
   * - 0x02C
     - ``POWER_LONG``
     - RO
     - [31:0] long-window power average
   * - 0x030
     - ``CURRENT_AVG``
     - RO
     - [31:0] current average
   * - 0x100 + 4 d
     - ``DOMAIN_ENERGY``
     - RO
     - [22:0] ``A_d`` of the last period

Capping region, 0x7000
^^^^^^^^^^^^^^^^^^^^^^

Limiter ``j`` (0 short power, 1 long power, 2 current) has a block of four
registers at 0x7000 + 16 j.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Type
     - Fields (bits, reset)
   * - 0x000 + 16 j
     - ``CAP_LIMIT``
     - SH
     - [21:0] ``LIMIT`` 0; [31] ``ENABLE`` 0
   * - 0x004 + 16 j
     - ``CAP_KP``
     - SH
     - [15:0] ``KP`` 0x400
   * - 0x008 + 16 j
     - ``CAP_KI``
     - SH
     - [15:0] ``KI``; [20:16] ``KI_SHIFT``. Reset 32605 and 3 for limiters 0
       and 2, 26606 and 13 for limiter 1.
   * - 0x00C + 16 j
     - ``CAP_OUTPUT``
     - RO
     - [21:0] limiter output ``u_j``, 0x3FFFFF
   * - 0x040
     - ``CAP_EMERGENCY``
     - SH
     - [21:0] budget under a thermal trip, 0
   * - 0x044
     - ``CAP_STATUS``
     - RO
     - [21:0] budget; [26:24] binding input
   * - 0x050 + 4 j
     - ``CAP_INTEGRAL``
     - RO
     - [21:0] ``floor(I_j / 2**24)``, 0

Allocation region, 0x8000
^^^^^^^^^^^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Type
     - Fields (bits, reset)
   * - 0x000
     - ``BUDGET_CEIL``
     - SH
     - [21:0] power units, 0
   * - 0x004
     - ``BOOST_QUANTUM``
     - SH
     - [15:0] power units, 0
   * - 0x008
     - ``ALLOC_STATUS``
     - RO
     - [0] ``SCALED``; [27:16] cycles of the last pass
   * - 0x00C
     - ``GRANT_SUM``
     - RO
     - [21:0] sum of the grants of the last pass
   * - 0x010
     - ``BUDGET``
     - RO
     - [21:0] budget of the last pass
   * - 0x100 + 4 c
     - ``CORE_MIN``
     - SH
     - [15:0] minimum of core ``c``, 0
   * - 0x200 + 4 c
     - ``CORE_WEIGHT``
     - SH
     - [7:0] weight of core ``c``, 1
   * - 0x300 + 4 c
     - ``CORE_GRANT``
     - RO
     - [15:0] grant of core ``c``
   * - 0x400 + 4 d
     - ``DOMAIN_TARGET``
     - RO
     - [2:0] target level; [6:4] requested level of domain ``d``

DVFS region, 0x9000
^^^^^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Type
     - Fields (bits, reset)
   * - 0x000
     - ``DVFS_CTRL``
     - RW
     - [0] ``ENABLE`` 0
   * - 0x004
     - ``DVFS_STATUS``
     - RO
     - [7:0] command outstanding per domain; [8] ``ACTIVE``; [9] VF table pending
   * - 0x008
     - ``DVFS_FAULT``
     - W1C
     - [7:0] domain in fault, 0. Clearing a bit clears the fault.
   * - 0x00C
     - ``DVFS_STRAY``
     - CNT
     - [15:0] stray responses, 0
   * - 0x010
     - ``DVFS_ACCEPT_TIMEOUT``
     - RW
     - [23:0] cycles, 0
   * - 0x014
     - ``DVFS_RESPONSE_TIMEOUT``
     - RW
     - [23:0] cycles, 0
   * - 0x018
     - ``DVFS_BOOT_VID``
     - RW
     - [7:0] 0
   * - 0x01C
     - ``VF_COMMIT``
     - CMD
     - [0]
   * - 0x020 + 4 d
     - ``DOMAIN_STATE``
     - RO
     - [7:0] VID and [13:8] ratio, each not specified while its known bit
       is 0; [16] VID known; [17] ratio known; [18] fault;
       [21:19] cause, 0 while not in fault; [22] command outstanding; [26:24] target level
   * - 0x100 + 8 l
     - ``VF_LEVEL``
     - VF
     - [7:0] ``VID``, 0; [13:8] ``RATIO``, 0
   * - 0x104 + 8 l
     - ``VF_POWER``
     - VF
     - [15:0] ``POWER`` per core, 0; [31:16] ``ENERGY_SCALE``, 0

Fault causes are 1 regulator accept timeout, 2 regulator response timeout,
3 regulator error, 4 clock-generator accept timeout, 5 clock-generator
response timeout and 6 clock-generator error.

Event log region, 0xA000
^^^^^^^^^^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Type
     - Fields (bits, reset)
   * - 0x000
     - ``LOG_DATA_LO``
     - RO
     - [31:0] bits [31:0] of the oldest entry, 0 when the log is empty. A
       read removes the entry.
   * - 0x004
     - ``LOG_DATA_HI``
     - RO
     - [31:0] ``TIME`` of the entry last read from ``LOG_DATA_LO``, 0
   * - 0x008
     - ``LOG_COUNT``
     - RO
     - [7:0] entries in the log, 0
   * - 0x00C
     - ``LOG_DROP``
     - CNT
     - [15:0] events dropped, counted one edge after the drop, 0
   * - 0x010
     - ``LOG_NO_SNAPSHOT``
     - CNT
     - [15:0] ``RES_SET`` entries appended without a snapshot, 0
   * - 0x014
     - ``SNAP_RELEASE``
     - REL
     - [7:0] slot at the release pointer, 0
   * - 0x018
     - ``SNAP_STATUS``
     - RO
     - [8:0] slots reserved, 0; [24:16] reserved slots whose entries have
       been read, 0; [31] copy queue not empty
   * - 0x01C
     - ``SNAP_INFO``
     - RO
     - [7:0] ``W``, words per slot; [24:16] ``SLOTS``
   * - 0x400 + 4 a
     - ``SNAP_WORD``
     - RO
     - [31:0] word ``a`` of the snapshot memory, for ``a < SLOTS * W``. Not
       cleared by reset.

LDO region, 0xB000
^^^^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Type
     - Fields (bits, reset)
   * - 0x000
     - ``LDO_CTRL``
     - RW
     - [0] ``ENABLE``, 0; [9:8] ``DROOP_LEVEL``, 0
   * - 0x004
     - ``LDO_HEADROOM``
     - RW
     - [7:0] VID codes, 0
   * - 0x008
     - ``LDO_SWITCH``
     - RW
     - [7:0] cycles, 0
   * - 0x00C
     - ``LDO_VID_MIN``
     - RW
     - [7:0] setpoint floor, 0
   * - 0x010
     - ``LDO_FAULT``
     - W1C
     - [31:0] sticky fault bit ``X`` of cores 0 to 31, 0. A clear has no
       effect while the core's synchronized fault input is high.
   * - 0x014
     - ``LDO_FAULT_HI``
     - W1C
     - [31:0] the same for cores 32 to 63, 0. Mapped only at
       ``NUM_CORES = 64``.
   * - 0x020 + 4 d
     - ``LDO_HELD_VID``
     - RO
     - [7:0] held VID of domain ``d``, 255
   * - 0x100 + 4 c
     - ``LDO_CORE``
     - RW
     - [0] ``ENABLE``, 0; [13:8] ``TRIM``, VID codes, 0
   * - 0x200 + 4 c
     - ``LDO_CORE_STATE``
     - RO
     - [7:0] ``SETPOINT`` (``V``), 0; [8] ``REGULATE`` (``R``), 0;
       [9] ``FAULT`` (``X``), 0; [10] ``SWITCHED`` (``W``), 1;
       [23:16] ``HELD`` (``H``), 255

``LDO_CORE`` and ``LDO_CORE_STATE`` are mapped for ``c < NUM_CORES``. Every
value of every field is legal. The state fields read the lane as it is in
the cycle of the read, with ``SWITCHED`` judged against the present
``LDO_SWITCH``.

Phase region, 0xC000
^^^^^^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Type
     - Fields (bits, reset)
   * - 0x000
     - ``PHASE_CTRL``
     - RW
     - [0] ``ENABLE``, 0
   * - 0x004
     - ``PHASE_SITE_EN``
     - RW
     - [15:0] enable of each site, 0. Bits of sites at or above
       ``NUM_SITES`` read 0 and ignore writes.
   * - 0x008
     - ``STRETCH_LEAD``
     - RW
     - [7:0] ``L``, cycles, 0
   * - 0x00C
     - ``STRETCH_WIDTH``
     - RW
     - [7:0] ``W``, 1/256 of a turn, 64
   * - 0x010
     - ``PHASE_LOOP``
     - RW, locked
     - [3:0] ``DCS``, 8; [12:8] ``LPO``, 3; [20:16] ``KPO``, 6;
       [28:24] ``KIO``, 11
   * - 0x014
     - ``PHASE_RANGE``
     - RW, locked
     - [15:0] ``RANGE``, 1/256 of the tracked bin's spacing, 256
   * - 0x018
     - ``PHASE_AMP``
     - RW, locked
     - [15:0] ``AMP``, 1,024
   * - 0x01C
     - ``PHASE_SETTLE``
     - RW, locked
     - [15:0] ``SETTLE``, cycles, 2,048
   * - 0x020
     - ``PHASE_LOCK``
     - RW, locked
     - [15:0] ``LOCKN``, 1,024; [31:16] ``UNLOCKN``, 512, both in units
       of ``2**LS`` cycles
   * - 0x100 + 16 s
     - ``PHASE_STATE``
     - RO
     - [0] ``RUNNING`` (``st`` is ``SEED`` or ``TRACK``), 0; [1] ``LOCKED``
       (``lk``), 0; [2] ``SETTLED`` (``n >= SETTLE``), 0; [3] ``SEEDING``
       (``st`` is ``SEED``), 0; [11:8] ``BIN`` (``j``), 0
   * - 0x104 + 16 s
     - ``PHASE_FREQ``
     - RO
     - [31:0] ``F``, 2**32 a turn per cycle, 0
   * - 0x108 + 16 s
     - ``PHASE_AMP_I``
     - RO
     - [31:0] ``Iv``, signed, 0

A write to a locked register while ``PHASE_CTRL.ENABLE`` is 1 completes with
``PSLVERR`` and changes nothing. Every value of every field is legal
otherwise. ``PHASE_STATE``, ``PHASE_FREQ`` and ``PHASE_AMP_I`` are mapped for
``s < NUM_SITES``, and offset 0x10C + 16 s is not mapped. They read the
tracker as it is in the cycle of the read.

Sharing region, 0xD000
^^^^^^^^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Type
     - Fields (bits, reset)
   * - 0x000
     - ``SHARE_CTRL``
     - RW
     - [0] ``ENABLE``, 1 when ``i_share_strap`` is high and the straps are
       not in error, else 0
   * - 0x004
     - ``SHARE_PLATFORM``
     - RW
     - [24:0] ``P``, ``i_socket_count * SHARE_FLOOR_RESET`` (0 when the
       straps are in error)
   * - 0x008
     - ``SHARE_FLOOR``
     - RW, locked
     - [21:0] ``F``, ``SHARE_FLOOR_RESET``
   * - 0x00C
     - ``SHARE_WEIGHT``
     - RW
     - [7:0] ``W``, 1
   * - 0x010
     - ``SHARE_EPOCH``
     - RW, locked
     - [7:0] control periods, 8
   * - 0x014
     - ``SHARE_TIMEOUT``
     - RW, locked
     - [5:0] ``T``, control periods, 16
   * - 0x018
     - ``SHARE_RETRY``
     - RW, locked
     - [7:0] control periods, 4
   * - 0x01C
     - ``SHARE_LOSS``
     - RW, locked
     - [7:0] control periods, 12
   * - 0x020
     - ``SHARE_STRAPS``
     - RO
     - [3:0] ``i_socket_id``; [7:4] ``i_socket_count``; [8]
       ``i_share_strap``; [9] ``STRAP_ERROR``; [19:16] ``NUM_SOCKETS``
   * - 0x024
     - ``SHARE_S``
     - RO
     - [21:0] ``S``, ``SHARE_FLOOR_RESET``
   * - 0x028
     - ``SHARE_H``
     - RO
     - [21:0] ``H``, 0
   * - 0x02C
     - ``SHARE_D``
     - RO
     - [21:0] ``D``, 0
   * - 0x030
     - ``SHARE_MEMBER``
     - RO
     - [1:0] contact state (0 ``NONE``, 1 ``CONTACT``, 2 ``LOST``), 0;
       [7:4] ``SEQ`` of the last applied grant, 0; [8] ``ACK``, 0; [9] a
       report waits, 0
   * - 0x034
     - ``SHARE_COORD``
     - RO
     - [0] the start quiet time runs, up to the last reclaim that ends it,
       0, or 1 at socket 0 after a reset that ends with a start edge; [1] a
       floor mismatch has been seen since the start edge, 0; [31:16]
       ``SHARE_EPOCHS``, epochs completed since the start edge, wrapping, 0
   * - 0x038
     - ``SHARE_SUM``
     - RO
     - [24:0] sum of ``C_s``, 0, or ``i_socket_count * SHARE_FLOOR_RESET``
       at socket 0 after a reset that ends with a start edge
   * - 0x03C
     - ``SHARE_HELD_P``
     - RO
     - [24:0] ``P`` that the table is held to, 0, or
       ``i_socket_count * SHARE_FLOOR_RESET`` at socket 0 after a reset that
       ends with a start edge
   * - 0x040
     - ``SHARE_TX_FRAMES``
     - RO
     - [15:0], 0
   * - 0x044
     - ``SHARE_RX_FRAMES``
     - RO
     - [15:0], 0
   * - 0x048
     - ``SHARE_DROP_CRC``
     - RO
     - [15:0], 0
   * - 0x04C
     - ``SHARE_DROP_SHORT``
     - RO
     - [15:0], 0
   * - 0x050
     - ``SHARE_DROP_TYPE``
     - RO
     - [15:0], 0
   * - 0x054
     - ``SHARE_DROP_DEST``
     - RO
     - [15:0], 0
   * - 0x058
     - ``SHARE_DROP_SRC``
     - RO
     - [15:0], 0
   * - 0x100 + 32 s
     - ``SOCK_C``
     - RO
     - [21:0] ``C_s``, 0, or ``SHARE_FLOOR_RESET`` for
       ``s < i_socket_count`` at socket 0 after a reset that ends with a
       start edge
   * - 0x104 + 32 s
     - ``SOCK_TARGET``
     - RO
     - [21:0] target of the last epoch, 0
   * - 0x108 + 32 s
     - ``SOCK_PENDING``
     - RO
     - [21:0] pending value, 0 when none
   * - 0x10C + 32 s
     - ``SOCK_REPORT_H``
     - RO
     - [21:0] ``H`` of the last report, 0
   * - 0x110 + 32 s
     - ``SOCK_REPORT_D``
     - RO
     - [21:0] ``D`` of the last report, 0
   * - 0x114 + 32 s
     - ``SOCK_REPORT_F``
     - RO
     - [21:0] ``F`` of the last report, 0
   * - 0x118 + 32 s
     - ``SOCK_STATE``
     - RO
     - [1:0] contact state (0 ``START``, 1 ``CONTACT``, 2 ``QUIET``, 3
       ``OUT``); [2] pending valid; [3] held; [7:4] ``SEQ`` of the newest
       grant; [11:8] unanswered count; [19:12] ``W`` of the last report;
       [23:20] ``SEQ`` of the last report; [24] ``ACK`` of the last report;
       [25] a report has been seen; [26] floor mismatch of the last report.
       All 0 after reset.

The locked registers are written only while ``SHARE_CTRL.ENABLE`` is 0. A
write to one of them while it is 1 completes with ``PSLVERR`` and changes
nothing, as does a write with a field of 0 to ``SHARE_EPOCH``,
``SHARE_TIMEOUT``, ``SHARE_RETRY`` or ``SHARE_LOSS`` (bits outside the field
are ignored), a write of ``P`` below ``i_socket_count * F``, and a write that
sets ``ENABLE`` while the straps are in error or ``P`` is below
``i_socket_count * F``. ``W`` takes effect at the next report.

The counters are cleared at every start edge. At the start edge of the
coordinator its registers take their start state: ``SHARE_COORD`` reads 1
(the start quiet time runs), ``SOCK_C`` is ``F`` for every socket below
``i_socket_count`` and 0 above, ``SHARE_SUM`` is ``i_socket_count * F``,
``SHARE_HELD_P`` is ``P``, and ``SOCK_TARGET``, ``SOCK_PENDING``, the
report registers and ``SOCK_STATE`` are 0. When ``SHARE_CTRL.ENABLE``
resets to 1 the last reset edge is a start edge, so at socket 0 these
registers leave reset in the start state of the reset settings, as the
reset column gives. The per-socket registers are mapped
for ``s < NUM_SOCKETS`` on every socket, and read the coordinator as it is
in the cycle of the read, which at a socket other than 0 stays in its reset
state. Offset 0x11C + 32 s is not mapped.

Outside this release
--------------------

Every unit named in this document is built and wired at the top level. The
later work that remains (guardband tracking and learned voltage-frequency
curves) is not part of this release.

Unit interfaces
---------------

The units are connected as below. Every unit uses ``i_clk`` and ``i_rst_n``,
and the types are those of ``wk_pkg``. Arrays are packed, indexed by site,
core, domain or level.

.. list-table::
   :header-rows: 1

   * - Unit
     - Inputs
     - Outputs
   * - ``wk_timebase``
     - none
     - ``o_period_strobe``, ``o_timestamp``
   * - ``wk_sync``
     - ``i_async``
     - ``o_sync``
   * - ``wk_sense``
     - ``i_code``, ``i_valid``, ``i_site_cfg``, ``i_fault_cfg``,
       ``i_nominal_vid``
     - ``o_site_level`` (registered at edge n+2), ``o_cal_sample`` and
       ``o_cal_valid`` (registered at edge n+2), ``o_site_fault``,
       ``o_miss_set``, ``o_stuck_set``, ``o_fault_enter``
   * - ``wk_droop``
     - ``i_site_level``, ``i_site_mask``, ``i_cfg``, ``i_damp_pulse``,
       ``i_ldo_allow``, ``i_ldo_stall``, ``i_ldo_droop_level``,
       ``i_predict``
     - ``o_core_throttle``, ``o_clk_stretch``, ``o_domain_level``,
       ``o_escalate``, ``o_ldo_regulate``
   * - ``wk_alloc``
     - ``i_sample``, ``i_start``, ``i_budget``, ``i_quantum``, ``i_core_min``,
       ``i_core_weight``, ``i_vf``, ``i_core_req_level``, ``i_core_boost_req``
     - ``o_core_grant``, ``o_core_boost_ack``, ``o_domain_target``,
       ``o_domain_req``, ``o_done``, ``o_busy``, ``o_grant_sum``,
       ``o_budget``, ``o_pass_budget``, ``o_demand_sum``, ``o_scaled``,
       ``o_cycles``
   * - ``wk_dvfs``
     - ``i_cfg``, ``i_vf``, ``i_vf_pending``, ``i_domain_target``,
       ``i_fault_clear``, ``i_stray_clear``, ``i_held_vid``, the command and
       response ports
     - the command ports, ``o_nominal_vid``, ``o_ready``, ``o_status``,
       ``o_active``, ``o_fault_set``, ``o_stray_count``, ``o_stray_event``
   * - ``wk_ldo``
     - ``i_cfg``, ``i_core_cfg``, ``i_nominal_vid``, ``i_ready``,
       ``i_fault_sync``, ``i_fault_clear``, ``i_regulate``,
       ``i_event_ready``
     - ``o_allow``, ``o_stall``, ``o_vid``, ``o_held_vid``, ``o_status``,
       ``o_fault``, ``o_fault_set``, ``o_event_valid``, ``o_event_core``
   * - ``wk_phase``
     - ``i_cfg``, ``i_site_enable``, ``i_cal_sample``, ``i_site_fault``,
       ``i_bin_flag``, ``i_bin_avg``, ``i_res_valid``, ``i_res_bin``,
       ``i_res``, ``i_ratio``, ``i_block_log``, ``i_site_mask``,
       ``i_event_ready``
     - ``o_predict``, ``o_status``, ``o_lost``, ``o_event_valid``,
       ``o_event``
   * - ``wk_decim``
     - ``i_sample``, ``i_ratio``, ``i_restart``
     - ``o_ratio``, ``o_strobe``, ``o_sample``
   * - ``wk_goertzel``
     - ``i_strobe``, ``i_sample``, ``i_site_fault``, ``i_cfg_shadow``,
       ``i_word_shadow``, ``i_enable_shadow``, ``i_commit``,
       ``i_sweep_load``, ``i_sweep_site``, ``i_sweep_bin``,
       ``i_sweep_word``, ``i_sweep_active``
     - ``o_pending``, ``o_tag``, ``o_cfg_active``, ``o_decim_ratio``,
       ``o_decim_restart``, ``o_boundary``, ``o_block_count``,
       ``o_res_valid``, ``o_res_bin``, ``o_res``, ``o_res_changed``,
       ``o_wide_valid``, ``o_wide_power``, ``o_wide_ok``, ``o_wide_tag``
   * - ``wk_resdet``
     - ``i_res_valid``, ``i_res_bin``, ``i_res``, ``i_res_changed``,
       ``i_wide_valid``, ``i_wide_power``, ``i_wide_ok``, ``i_wide_tag``,
       ``i_site_fault``, ``i_boundary``, ``i_cfg``, ``i_sweep_cfg``,
       ``i_sweep_start``
     - ``o_site_flag``, ``o_bin_flag``, ``o_avg``, ``o_set_event``,
       ``o_clear_event``, ``o_sweep_load``, ``o_sweep_site``,
       ``o_sweep_bin``, ``o_sweep_word``, ``o_sweep_active``,
       ``o_sweep_done``, ``o_sweep_peak_word``, ``o_sweep_peak_power``
   * - ``wk_telem``
     - ``i_core_events``, ``i_domain_temp``, ``i_therm_trip``,
       ``i_period_strobe``, ``i_domain_level``, ``i_vf``, ``i_cfg``
     - ``o_core_current``, ``o_package_energy``, ``o_power_short``,
       ``o_power_long``, ``o_current_avg``, ``o_period_energy``,
       ``o_period_current``, ``o_domain_energy``, ``o_periods``, ``o_done``,
       ``o_trip``, ``o_domain_hot``, ``o_therm_event``
   * - ``wk_damp``
     - ``i_core_current``, ``i_site_flag``, ``i_site_mask``, ``i_cfg``
     - ``o_damp_pulse``, ``o_tight``
   * - ``wk_cap``
     - ``i_start``, ``i_power_short``, ``i_power_long``, ``i_current_avg``,
       ``i_trip``, ``i_ceiling``, ``i_cfg``, ``i_share``,
       ``i_share_enable``
     - ``o_budget``, ``o_budget_binding``, ``o_local_budget``, ``o_done``,
       ``o_binding``, ``o_limit_event``, ``o_outputs``, ``o_integral``
   * - ``wk_share``
     - ``i_socket_id``, ``i_socket_count``, ``i_enable``,
       ``i_enable_reset``, ``i_cfg``, ``i_period_strobe``, ``i_pass_start``,
       ``i_pass_done``, ``i_pass_budget``, ``i_force_budget``,
       ``i_demand_sum``, ``i_local_budget``, ``i_event_ready``, the link
       ports
     - ``o_share``, ``o_share_enable``, ``o_hold``, ``o_demand``,
       ``o_member_status``, ``o_coord_status``, ``o_counters``,
       ``o_table``, ``o_event_valid``, ``o_event_index``,
       ``o_event_kind``, ``o_contact_lost``, ``o_floor_mismatch``, the
       link ports
   * - ``wk_regs``
     - APB, ``i_period_strobe``, ``i_timestamp``, ``i_therm_trip``, status
       and event inputs of every unit
     - APB, ``o_irq``, the settings of every unit, ``o_fault_clear``,
       ``o_stray_clear``, ``o_vf_pending``

``wk_alloc`` samples the core requests in the cycle ``i_sample`` is high and
uses ``i_budget`` in the cycle ``i_start`` is high. In this release both are
the period strobe delayed by one cycle. ``o_done`` is a one-cycle pulse in the
cycle the results change. ``wk_regs`` applies the shadowed groups at the
period strobe and holds the active copies on its outputs. ``o_fault_clear``
and ``o_stray_clear`` are high in the access cycle in which the APB write
completes, so the sequencer acts at the same edge as the write.

The spectrum path runs from ``wk_sense`` through ``wk_decim`` and
``wk_goertzel`` into ``wk_resdet``. ``wk_goertzel`` decides every apply and
drives ``o_decim_restart`` with the new ratio at an apply that changes it.
Its results leave one bin per cycle, the same bin index at every site, with
``o_res_valid`` high, and the wideband word of each site follows with
``o_wide_valid``. ``o_res_changed`` is high beside a site's result when the
result is marked (see `Averages`_). ``wk_cap`` drives ``i_budget`` of ``wk_alloc`` from
registered values only, so a budget ceiling applied at a strobe edge is used
by the pass that starts in the next cycle, as before.
``wk_decim`` takes the new ratio at the edge that ends the restart cycle and
shows the ratio in force on ``o_ratio``, which is what ``wk_phase`` uses.
``i_block_log`` of ``wk_phase`` is the ``BLOCK_LOG`` field of
``o_cfg_active`` of ``wk_goertzel``.

``wk_cap`` forms ``o_local_budget``, the release 1.2 budget, and
``o_budget``, its minimum with ``i_share`` while ``i_share_enable`` is high.
``o_budget_binding`` is the binding input of ``o_budget`` in the same cycle,
which ``CAP_STATUS`` shows, and ``o_binding`` is the same value one edge
later, which times the limit event and gives its log data.
``wk_alloc`` shows on ``o_pass_budget`` the budget that the pass in progress
sampled (that of the last pass when idle), and on ``o_demand_sum`` the sum
of the cores' demands ``d`` of the pass whose grants are in force, which
changes with ``o_budget``. ``wk_share`` takes ``i_pass_start`` in the
cycle ``wk_alloc`` samples its budget and ``i_pass_done`` from ``o_done``,
and ``i_enable_reset`` is the reset value of ``SHARE_CTRL.ENABLE``, so that
its reset state is its start state when the strap enables sharing. Its
event outputs feed the pending bits of the sharing event source in
``wk_share`` itself, and ``o_contact_lost`` and ``o_floor_mismatch`` are
one-cycle pulses that set the interrupt status bits.

Each register region other than the global one is a block of its own below
``wk_regs``. A region block sees the access offset, the write data and three
strobes: the address is in its region, a write completes at this edge, and a
read's first access cycle captures at this edge. It answers whether the
offset is mapped and whether a write there is legal, and gives its registered
read value in the second access cycle.

The offset and write data come straight from the bus and hold from the setup
cycle to the end of the transfer. ``wk_regs`` samples the block's write
legality in the setup cycle of a write, and the block's write strobe is high
in the first access cycle only when the write was legal, so the write acts at
the edge that completes it. The mapped answer is sampled in the first access
cycle of a read, the cycle of the read strobe. Both answers depend on the
offset, the write data and the block's state only, never on the strobes. A
block with loop-group registers also takes the apply strobe, which is high in
the period-strobe cycle whose edge applies the loop group. The event log
block alone can stretch a read, for a snapshot word.

``wk_regs`` takes every unit's event pulses, sets the interrupt status bits
from them and offers them to the event log, and takes ``o_avg`` of
``wk_resdet`` for the snapshot copies. The DVFS fault cause is taken from the
sequencer's status one cycle after its fault pulse, once the sequencer has
registered it.

``wk_ldo`` holds every lane's state except ``R``, which ``wk_droop``
registers at edge 5 beside the throttle and returns as ``i_regulate``.
``o_allow`` is the first rule of `Lane rules`_ without the droop term, and
``wk_droop`` ands it with the droop term of the core's domain. ``o_stall`` is
the next value of ``Z``. ``o_ready`` of ``wk_dvfs`` is the sequencer-ready
term per domain, and ``o_held_vid`` of ``wk_ldo`` is the minimum per domain,
formed from registers and read by the sequencer's decision. ``o_event_valid``
and ``o_event_core`` offer the lowest pending core, and ``i_event_ready`` of
the event log is high when the LDO source's holding register is empty or
taken at this edge. ``o_fault_set`` is high in a cycle whose edge is a fault
edge of some core.

``wk_phase`` takes the spectrum input ``o_cal_sample`` and ``o_site_fault``
of ``wk_sense``, the bin flags and averages of ``wk_resdet``, and the result
stream of ``wk_goertzel``, from which it keeps the word of each bin's last
result. ``i_ratio`` is the ratio in force. ``o_predict`` is the registered
predicted request per domain, which ``wk_droop`` ORs into its stretch
register. ``o_lost`` is high in a cycle whose edge is a lock loss of some
tracker. ``o_event_valid`` and ``o_event`` offer the next pending lock event,
and ``i_event_ready`` is high when the phase source's holding register is
empty or taken at this edge.
