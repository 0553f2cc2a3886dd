Capping controller
------------------

The capping controller (``lat_cap_ctrl``) runs once an epoch, started by the
averager's ``i_avg_valid`` strobe. It forms a scaled headroom for each of the
23 limits, takes the smallest one over the enabled limits as the error
``e``, and runs a position-form PI loop with anti-windup that turns ``e``
into the granted budget. One multiplier is shared by the whole calculation,
one limit a cycle, so the grant is ready exactly 32 cycles after the start.

Ports
~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``i_cfg``
     - in
     - ``cap_cfg_t``
     - Power limits, limit enables, gains, Kp, Ki, minimum and maximum grant
   * - ``i_ct_cfg``
     - in
     - ``ct_cfg_t``
     - Rail-current limits and thermal limits (other fields unused)
   * - ``i_avg_valid``
     - in
     - 1
     - Start strobe, one cycle an epoch
   * - ``i_fast_mw``, ``i_short_mw``, ``i_long_mw``
     - in
     - 20, 20, 20
     - Window averages in milliwatts
   * - ``i_cur_latest``
     - in
     - 4 x 12
     - Latest current code per rail
   * - ``i_therm_latest``
     - in
     - 16 x 10
     - Latest thermal code per cluster
   * - ``i_floor_sum``
     - in
     - 20
     - Sum of the floors of the present allocation domains, in milliwatts
   * - ``o_valid``
     - out
     - 1
     - One-cycle strobe in the cycle the outputs change
   * - ``o_grant_mw``
     - out
     - 20
     - Granted budget in milliwatts
   * - ``o_integ``
     - out
     - 34, signed
     - Integrator ``I``, milliwatts with 12 fractional bits
   * - ``o_headroom``
     - out
     - 24, signed
     - Error ``e`` of the last run
   * - ``o_bind``
     - out
     - 5
     - Index of the binding limit, 31 when no limit is enabled
   * - ``o_sat_hi``, ``o_sat_lo``
     - out
     - 1, 1
     - The unclamped grant was above the top or below the bottom of the range

Timing
~~~~~~

Call the cycle in which ``i_avg_valid`` is high cycle ``A``. Every input and
every setting the controller uses is sampled in cycle ``A`` only. In cycle
``A + 32`` ``o_valid`` is high for one cycle and all six outputs change
together. They hold until the next run. The controller is busy from ``A + 1``
to ``A + 31``, and a strobe of ``i_avg_valid`` in that time is ignored. In
the full design ``A`` is at most epoch cycle 330, so the grant is ready by
epoch cycle 362 and the controller is idle long before the next boundary.

Reset sets ``I``, ``o_grant_mw``, ``o_headroom``, ``o_sat_hi``,
``o_sat_lo`` and ``o_valid`` to 0 and ``o_bind`` to 31.

Headroom
~~~~~~~~

The signed difference of limit ``i`` is formed from the values sampled in
cycle ``A``:

.. list-table::
   :header-rows: 1

   * - Index ``i``
     - Limit
     - Difference
   * - 0
     - Fast window
     - ``limit_mw[0] - i_fast_mw``
   * - 1
     - Short window
     - ``limit_mw[1] - i_short_mw``
   * - 2
     - Long window
     - ``limit_mw[2] - i_long_mw``
   * - 3 to 6
     - Rail current ``r = i - 3``
     - ``i_ct_cfg.cur_limit[r] - i_cur_latest[r]``
   * - 7 to 22
     - Thermal, cluster ``k = i - 7``
     - ``i_ct_cfg.therm_limit[k] - i_therm_latest[k]``

Each difference is exact (at most 21 bits signed). It is scaled by the gain
``gain[i]``, unsigned Q8.8, and saturated:

.. code-block:: text

   h[i] = sat24((diff[i] * gain[i]) >>> 8)

``>>>`` is the arithmetic shift, a floor toward minus infinity, and
``sat24`` clamps to -8388608 .. 8388607. A limit with ``limit_en[i]`` low
is skipped. ``e`` is the smallest ``h[i]`` over the enabled limits and
``o_bind`` is its index, the lowest index on a tie. With no limit enabled,
``e = 8388607`` and ``o_bind = 31``.

PI loop
~~~~~~~

Kp and Ki are unsigned Q4.12 (``i_cfg.kp``, ``i_cfg.ki``). The integrator
``I`` is signed with 12 fractional bits and is held in 34 bits. The range
of the grant comes from the settings and the floor sum:

.. code-block:: text

   lo = max(min_mw, i_floor_sum)
   hi = min(max_mw, limit_mw[0])
   if lo > hi: lo = hi

Then, with ``I`` the integrator before the run:

.. code-block:: text

   u      = I + kp * e                     (42-bit signed, exact)
   g      = u >>> 12                       (floor)
   sat_hi = g > hi
   sat_lo = g < lo
   grant  = min(max(g, lo), hi)
   hold   = (sat_hi and e > 0) or (sat_lo and e < 0)
   s      = I if hold else I + ki * e      (42-bit signed, exact)
   I_new  = min(max(s, lo * 4096), hi * 4096)

No intermediate can wrap: ``kp * e`` and ``ki * e`` are below ``2^39`` in
magnitude, ``I`` lies in 0 to ``0xFFFFF * 4096`` after every run, and each
sum is kept in 42 bits. Because ``I`` is clamped to the grant range every
run, a large headroom held for any number of epochs leaves ``I`` at ``hi *
4096``, whatever Ki is. Integration away from a saturated side is never
held, so the loop leaves a clamp as soon as the error changes sign.

The outputs are ``o_grant_mw = grant``, ``o_integ = I_new``, ``o_headroom
= e``, ``o_sat_hi = sat_hi`` and ``o_sat_lo = sat_lo``. ``I_new`` is the
``I`` of the next run.

Worked example
~~~~~~~~~~~~~~

Only limit 0 is enabled, with gain 0x0100, ``limit_mw[0]`` 200000 and a
fast average of 190000, so ``e = 10000``. With ``I = 150000 * 4096``,
``kp`` 0x0800, ``ki`` 0x0400, ``min_mw`` 0, ``max_mw`` 0xFFFFF and a floor
sum of 20000, the range is 20000 to 200000. Then ``u = 614400000 + 2048 *
10000``, ``g = 155000``, no flag is set and the grant is 155000. ``I_new =
614400000 + 1024 * 10000 = 624640000`` (152500 mW).
