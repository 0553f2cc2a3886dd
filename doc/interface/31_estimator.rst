Power estimator
---------------

The power estimator (``lat_estimator``) turns the event counts of one epoch
into milliwatts. During epoch ``n+1`` it reads the 256 telemetry beats that
carry the counts of epoch ``n`` (the counted epoch), weighs them by the
voltage that each core ran at, adds the leakage of every present core and
reports the three results once, at epoch cycle 292. Every step is integer
arithmetic, so you can reproduce each result bit for bit from the rules
below.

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
     - ``est_cfg_t``
     - Weight table, leakage table and the two scales (epoch group)
   * - ``i_epoch_start``, ``i_epoch_cycle``
     - in
     - 1, 10
     - Epoch strobe (high exactly when the epoch cycle is 0) and epoch cycle
   * - ``i_beat``
     - in
     - ``tlm_beat_t``
     - Telemetry beat from the root of the collection tree
   * - ``i_vrep``
     - in
     - ``NV`` x ``vrep_t``
     - Voltage report per voltage domain for the counted epoch
   * - ``i_therm_code``
     - in
     - 16 x 10
     - Latest thermal code per cluster
   * - ``i_core_pg``
     - in
     - 64
     - Core power-gated
   * - ``o_valid``
     - out
     - 1
     - One-cycle strobe in the cycle the results change
   * - ``o_total_mw``, ``o_dyn_mw``, ``o_leak_mw``
     - out
     - 20, 20, 20
     - Epoch power, dynamic part and leakage part, unsigned milliwatts

Timing
~~~~~~

All cycles below are epoch cycles of the epoch in which the estimate is
computed.

.. list-table::
   :header-rows: 1

   * - Epoch cycle
     - Action
   * - 0
     - ``i_core_pg`` and ``i_therm_code`` are sampled. The dynamic
       accumulator and the leakage sum are cleared
   * - 1 to 279
     - A beat with ``valid`` high is accumulated. Beats in any other cycle
       are ignored
   * - 2 to 65
     - Core ``c`` reads the voltage code of its domain in cycle ``2 + c``
   * - 292
     - ``o_valid`` is high for one cycle and the three results change in
       that cycle. They hold until the next update

``i_vrep`` must be stable from epoch cycle 1 to 280, and ``i_cfg`` from
epoch cycle 1 to 291. Both hold in the full design, because the voltage
report is registered at the boundary and the estimator tables commit at the
boundary.

No result is produced in the epoch that begins at the first ``i_epoch_start``
after reset (epoch 0 of the timebase), because that epoch has no counted
epoch before it. Every later epoch produces exactly one ``o_valid``. The
calculation still runs in epoch 0, but its results are discarded. Reset sets
``o_valid`` and all three results to 0.

Dynamic power
~~~~~~~~~~~~~

A beat carries slot ``s`` (``i_beat.slot``), which names core ``c = s >> 2``
and beat ``b = s & 3``. Its data holds two 16-bit counts: ``k0 =
data[15:0]`` for event ``2b`` and ``k1 = data[31:16]`` for event ``2b+1``.
A beat with ``absent`` set counts as zero whatever its data. The estimator
does not check slot order or duplicates. Every accepted beat is added.

Core ``c`` belongs to voltage domain ``d = c / CORES_PER_V`` (``c >> 4`` in
the rail build, ``c`` in the ivr build). From ``i_vrep[d]`` it takes
``old_idx``, ``new_idx`` and ``n = min(n_old, 1024)``. The weight of event
``e`` is blended from the two rows of the weight table ``W[p][e] =
i_cfg.weight[p][e]`` (12-bit unsigned):

.. code-block:: text

   w(e) = floor((W[old_idx][e] * n + W[new_idx][e] * (1024 - n)) / 1024)

The result always lies in 0 to 4095. The RTL computes it as ``W[new_idx][e]
+ (((W[old_idx][e] - W[new_idx][e]) * n) >>> 10)``, which is the same
number. The beat adds ``k0 * w(2b) + k1 * w(2b+1)`` to the dynamic
accumulator ``dyn_acc``, an unsigned 38-bit register. The largest possible
sum, 512 counts of 65535 at weight 4095, is below ``2^38``, so it never
wraps. After the last beat:

.. code-block:: text

   dyn_mw = min((dyn_acc * i_cfg.dyn_scale) >> 24, 0xFFFFF)

``dyn_scale`` is 16-bit unsigned, so ``dyn_scale / 2^24`` is the energy of
one weight unit in milliwatts.

Leakage
~~~~~~~

A core is present when its ``i_core_pg`` bit was low in epoch cycle 0. For a
present core ``c`` the estimator takes the voltage code ``v =
i_vrep[d].vcode`` of its domain and the thermal code ``t`` that cluster ``c
>> 2`` had on ``i_therm_code`` in epoch cycle 0. With ``L[i][j] =
i_cfg.leak[i][j]`` (16-bit unsigned, row ``i`` by voltage, column ``j`` by
temperature):

.. code-block:: text

   i  = v[7:4]            fv = v[3:0]         i1 = min(i + 1, 15)
   j  = t[9:7]            ft = t[6:0]         j1 = min(j + 1, 7)

   leak_core = ( L[i ][j ] * (16 - fv) * (128 - ft)
               + L[i1][j ] * fv        * (128 - ft)
               + L[i ][j1] * (16 - fv) * ft
               + L[i1][j1] * fv        * ft ) >> 11

The bracket is at most ``65535 * 2048``, so ``leak_core`` fits 16 bits.
An absent core adds nothing. The sum over the present cores, ``leak_sum``,
fits 22 bits, and:

.. code-block:: text

   leak_mw  = min((leak_sum * i_cfg.leak_scale) >> 16, 0xFFFFF)
   total_mw = min(dyn_mw + leak_mw, 0xFFFFF)

The results appear as ``o_dyn_mw = dyn_mw``, ``o_leak_mw = leak_mw`` and
``o_total_mw = total_mw``. Every shift above is a floor shift of a
non-negative value.

Worked example
~~~~~~~~~~~~~~

One core reports count 1000 for event 0 and nothing else. Its domain went
from ``old_idx`` 2 to ``new_idx`` 5 with ``n_old`` 256, and ``W[2][0]`` is
100 and ``W[5][0]`` is 300. Then ``w(0) = floor((100 * 256 + 300 * 768) /
1024) = 250`` and ``dyn_acc = 250000``. With ``dyn_scale`` 0x8000,
``dyn_mw = (250000 * 32768) >> 24 = 488``.

A present core with ``v`` 0x38 and ``t`` 0x0C0 uses ``i`` 3, ``fv`` 8,
``j`` 1, ``ft`` 64. If every entry of the table is 1000, ``leak_core =
(1000 * 2048) >> 11 = 1000``.
