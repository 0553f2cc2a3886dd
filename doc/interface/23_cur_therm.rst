Current and thermal limiter
---------------------------

The limiter (``lat_cur_therm``) watches the four rail-current samples and the
sixteen thermal codes. A rail whose current stays above its limit for a
programmed number of consecutive samples trips the throttle channel of its
group in the sample cycle and holds it until the current has stayed at or
below the limit for another programmed number of samples. Rail ``r`` feeds
group ``r``. The latest current and thermal readings go to the registers,
the estimator and the capping controller.

.. list-table:: Limiter ports
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``i_cfg``
     - in
     - ``ct_cfg_t``
     - Limiter settings in force in this cycle
   * - ``i_cur_valid``, ``i_cur_sample``
     - in
     - 4, 4 x 12
     - Rail-current sample per rail, taken in a cycle with its valid high
   * - ``i_therm_valid``, ``i_therm_code``
     - in
     - 16, 16 x 10
     - Thermal code per cluster, taken in a cycle with its valid high
   * - ``o_cur_trip``
     - out
     - 4
     - Trip of rail ``r``, combinational, high only in the cycle of the tripping sample
   * - ``o_cur_hold``
     - out
     - 4
     - Rail ``r`` holds its throttle, registered, reset 0
   * - ``o_cur_latest``
     - out
     - 4 x 12
     - Latest valid current sample, registered, reset 0
   * - ``o_therm_latest``
     - out
     - 16 x 10
     - Latest valid thermal code, registered, reset 0
   * - ``o_therm_over``
     - out
     - 16
     - ``o_therm_latest[k] > therm_limit[k]``, combinational, a level

.. list-table:: Limiter settings (``ct_cfg_t``)
   :header-rows: 1

   * - Field
     - Register
     - Width
     - Use
   * - ``cur_limit[r]``
     - ``CT_CUR_LIMIT(r)`` [11:0]
     - 12
     - Current limit of rail ``r``. A sample above it is over
   * - ``trip_count``
     - ``CT_TRIP_COUNT`` [3:0]
     - 4
     - Consecutive over samples that trip, 0 is taken as 1
   * - ``release_count``
     - ``CT_RELEASE_COUNT`` [3:0]
     - 4
     - Consecutive samples at or below the limit that release the hold, 0 is taken as 1
   * - ``cur_level``
     - ``CT_CUR_LEVEL`` [2:0]
     - 3
     - Throttle level of a current trip, used by the droop sequencer
   * - ``therm_limit[k]``
     - ``CT_THERM_LIMIT(k)`` [9:0]
     - 10
     - Thermal limit of cluster ``k``

Rail current
~~~~~~~~~~~~

Each rail has a hold flag ``H`` and two 4-bit counters, the over count ``a``
and the under count ``b``, all reset to 0. Only a cycle in which
``i_cur_valid[r]`` is high is a sample, and nothing changes in any other
cycle. For a sample ``x`` in cycle ``s``, with the settings in force in
cycle ``s``, ``over`` is ``x > cur_limit[r]`` and ``N`` and ``M`` are
``trip_count`` and ``release_count`` with 0 taken as 1. The rail updates as
follows.

.. list-table:: Rail update on a sample
   :header-rows: 1

   * - State
     - Sample
     - Result
   * - ``H`` = 0
     - over, ``a + 1 >= N``
     - ``o_cur_trip[r]`` high in cycle ``s``, ``H`` set, ``a`` and ``b`` cleared
   * - ``H`` = 0
     - over, ``a + 1 < N``
     - ``a`` incremented
   * - ``H`` = 0
     - not over
     - ``a`` cleared
   * - ``H`` = 1
     - not over, ``b + 1 >= M``
     - ``H`` cleared, ``b`` cleared
   * - ``H`` = 1
     - not over, ``b + 1 < M``
     - ``b`` incremented
   * - ``H`` = 1
     - over
     - ``b`` cleared, no trip

``o_cur_hold[r]`` shows ``H``, so it rises in cycle ``s+1`` after the
tripping sample and falls in the cycle after the releasing sample. An over
sample during a hold neither trips again nor extends the hold by itself,
but it restarts the count of under samples. After a release the over count
starts from 0, so a new trip needs ``N`` new consecutive over samples. A
lower ``trip_count`` or ``release_count`` written while a count is running
applies to the next sample, which trips or releases at once when the count
already reaches it.

``o_cur_trip[r]`` is formed from the sample port in the sample cycle, so the
droop sequencer registers the trip at ``cur_level`` in cycle ``s+1`` and the
core ports of group ``r`` change in cycle ``s+4``. It is low while
``i_rst_n`` is low.

``o_cur_latest[r]`` takes every valid sample, so it shows the sample of
cycle ``s`` from cycle ``s+1``.

Thermal codes
~~~~~~~~~~~~~

``o_therm_latest[k]`` takes every code with ``i_therm_valid[k]`` high and
shows it from the next cycle. ``o_therm_over[k]`` compares the latest code
with the limit in force in the same cycle, so a limit write changes it from
the cycle after the write completes, and a new code from the cycle after
its sample. With the reset code of 0 no cluster is over.
