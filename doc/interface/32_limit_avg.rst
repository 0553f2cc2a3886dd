Limit averager
--------------

The limit averager (``lat_limit_avg``) turns each epoch power from the
estimator into the three window values compared against the power limits.
The fast window is the epoch power itself. The short and long windows are
exponentially weighted moving averages, each updated once an epoch with its
own shift. The window boundaries and the commit of limits, shifts and
lengths are handled by the timebase and the register block, so the averager
only uses the shifts in force.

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
     - ``avg_cfg_t``
     - Active ``short_shift`` and ``long_shift`` (4 bits each)
   * - ``i_est_valid``
     - in
     - 1
     - One-cycle pulse with a new epoch power
   * - ``i_est_mw``
     - in
     - 20
     - Epoch power in mW
   * - ``o_valid``
     - out
     - 1
     - One-cycle pulse, outputs updated
   * - ``o_fast_mw``
     - out
     - 20
     - Fast window, the last epoch power
   * - ``o_short_mw``
     - out
     - 20
     - Short window average, integer mW
   * - ``o_long_mw``
     - out
     - 20
     - Long window average, integer mW

Update
~~~~~~

Each window keeps a 28-bit unsigned state ``S`` with 20 integer and 8
fractional bits (mW times 256). When ``i_est_valid`` is high in cycle ``t``,
each window computes, with the power ``P = i_est_mw`` and the shift ``k``
read from ``i_cfg`` in the same cycle ``t``:

.. code-block:: text

   diff   = (P << 8) - S                 signed 29-bit, exact
   S_nxt  = S + (diff >>> k)             arithmetic shift, rounds toward minus infinity

In cycle ``t+1`` the new states are in force, ``o_valid`` is high for one
cycle, and the outputs show

.. list-table::
   :header-rows: 1

   * - Output
     - Value from cycle ``t+1`` until the next update
   * - ``o_fast_mw``
     - ``P``
   * - ``o_short_mw``
     - ``S_short[27:8]``, the integer part (truncated)
   * - ``o_long_mw``
     - ``S_long[27:8]``

The short window uses ``short_shift`` and the long window ``long_shift``.
With ``k = 0`` the state becomes ``P << 8`` exactly. The estimator raises
``i_est_valid`` once an epoch at no later than epoch cycle 300, so the
averager is updated by epoch cycle 301, inside the budget of cycle 330.
Nothing else changes the outputs, and ``o_valid`` is high in no other cycle.

Range
~~~~~

The state never overflows and never goes negative, so no saturation is
needed. Let ``M = (2^20 - 1) * 256``, the largest value of ``P << 8``, and
suppose ``0 <= S <= M``. Then ``diff`` lies in ``[-M, M]``, which fits the
signed 29-bit range. For ``diff >= 0`` the shifted value lies in
``[0, diff]``, so ``S <= S_nxt <= P << 8 <= M``. For ``diff < 0`` it lies in
``[diff, -1]``, so ``0 <= P << 8 <= S_nxt < S``. The state starts at 0 and
therefore stays in ``[0, M]`` for ever. Note that floor rounding makes a
falling average always move by at least one fractional step, so it reaches
``P << 8`` exactly. A rising average stops short of ``P << 8`` by less than
``2^k`` fractional steps once the difference shifts to zero.

Reset
~~~~~

Reset clears both states, every output and ``o_valid``. A pulse of
``i_est_valid`` while ``i_rst_n`` is low is ignored.

Assertions
~~~~~~~~~~

The module asserts that ``o_valid`` is high exactly in the cycle after each
``i_est_valid``, and that each state stays within ``[0, M]``.
