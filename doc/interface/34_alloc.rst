Budget allocator
----------------

The budget allocator turns the granted budget of the capping controller into
one P-state target per allocation domain. The rail build (``lat_alloc_rail``)
has 16 domains, one per cluster. The ivr build (``lat_alloc_ivr``) has 64
domains, one per core. The allocator runs once per grant. It fills a water
level over the present domains by weight, floor and ceiling, quantizes each
allocation to the highest P-state whose full-activity power fits, and hands
the remainder out one P-state at a time from a pointer that rotates every
run. In the rail build a cluster is priced at the voltage of its rail, and
P-states are lowered until the rail-priced total fits before the remainder
is handed out.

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
     - ``alloc_cfg_t``
     - Active allocator tables, constant while a run is in progress
   * - ``i_epoch_start``
     - in
     - 1
     - Epoch strobe at epoch cycle 0, used only for the schedule checks
   * - ``i_grant_valid``
     - in
     - 1
     - One-cycle pulse that starts a run
   * - ``i_grant_mw``
     - in
     - 20
     - Budget ``B`` in mW, sampled with ``i_grant_valid``
   * - ``i_core_pg``
     - in
     - 64
     - Core power-gated, sampled with ``i_grant_valid``
   * - ``o_valid``
     - out
     - 1
     - One-cycle pulse, the three outputs below updated in the same cycle
   * - ``o_target``
     - out
     - ``NA`` x 4
     - P-state target per domain
   * - ``o_floor_sum``
     - out
     - 20
     - Sum of the floors of the present domains, saturated to ``0xFFFFF``
   * - ``o_floor_limit``
     - out
     - 1
     - The floors of the present domains exceed ``B``

The outputs hold their values from the ``o_valid`` cycle until the next
``o_valid``. Their reset values are 0 (every target P0, floor sum 0, flag
low).

Timing
~~~~~~

A run starts in the cycle ``t0`` in which ``i_grant_valid`` is high, and
``o_valid`` is high in cycle ``t0 + 280`` in both builds, whatever the data.
The capping controller delivers its grant by epoch cycle 400, so the targets
are ready by epoch cycle 680. An ``i_grant_valid`` pulse that arrives while a
run is in progress (from ``t0 + 1`` to ``t0 + 280`` inclusive) is ignored.
The schedule never produces one, and the checks flag it.

A reset abandons a run in progress. No ``o_valid`` comes for it, the outputs
return to their reset values and the rotation pointer returns to 0. A grant
in the first cycle after reset starts a run normally.

Everything that the run reads is sampled or constant. ``B``, the core count
of every domain and the rotation pointer are captured in cycle ``t0``. The
``i_cfg`` tables belong to the epoch group, so they change only at an epoch
boundary and are read during the run without a copy. A commit that changes
them between ``t0`` and ``t0 + 280`` is outside the schedule and gives
undefined targets.

Domains and present cores
~~~~~~~~~~~~~~~~~~~~~~~~~

The core count ``n_k`` of domain ``k`` is the number of its cores whose
``i_core_pg`` bit is low in cycle ``t0``. In the rail build domain ``k`` is
cluster ``k`` (cores ``4k`` to ``4k+3``, ``n_k`` from 0 to 4). In the ivr
build domain ``k`` is core ``k`` (``n_k`` is 0 or 1). A domain with
``n_k = 0`` is gated. A gated domain gets allocation 0 and target P0, and it
is left out of every sum, every maximum and the promotion below.

The per-domain settings are read from ``i_cfg``: ``weight[k]`` (8 bits),
``floor_mw[k]`` and ``ceil_mw[k]`` (16 bits, mW), ``manual_target[k]``, and
the two 16-entry P-state tables ``pcoef[q]`` and ``vsq[q]`` (16 bits each).

Floor sum and floor limit
~~~~~~~~~~~~~~~~~~~~~~~~~

The floor sum ``F`` is the sum of ``floor_mw[k]`` over the present domains,
kept exact in 22 bits. ``o_floor_sum`` is ``min(F, 0xFFFFF)``.
``o_floor_limit`` is ``F > B``. Both are produced in every run, manual mode
included.

Water level
~~~~~~~~~~~

The allocation of a present domain at level ``L`` (24 bits, unsigned) is

.. code-block:: text

   x_k(L)     = (L * weight[k]) >> 8                    24 bits, truncated
   alloc_k(L) = max(floor_mw[k], min(x_k(L), ceil_mw[k]))   16 bits

and ``S(L)`` is the sum of ``alloc_k(L)`` over the present domains (exact, 22
bits). At the top level ``0xFFFFFF`` every domain with a non-zero weight
reaches its ceiling, because ``x_k`` is then at least ``0xFFFF``. A domain
with weight 0 stays at its floor. Where ``ceil_mw[k]`` is below
``floor_mw[k]`` the floor wins, and the domain gets its floor at every level.

``L`` is found by successive approximation, most significant bit first:

.. code-block:: text

   L = 0
   for bit in 23 downto 0:
       if S(L | (1 << bit)) <= B:
           L = L | (1 << bit)
   a_k = alloc_k(L)       for every present domain, 0 for a gated one

``alloc_k`` never decreases with ``L``, so ``L`` is the highest level with
``S(L) <= B``, or 0 when even ``S(0) = F`` exceeds ``B``. In that case every
present domain gets exactly its floor.

Prices and quantization
~~~~~~~~~~~~~~~~~~~~~~~

The full-activity power of one core at frequency P-state ``q`` and the
voltage of P-state ``r`` is

.. code-block:: text

   P(q, r) = (pcoef[q] * vsq[r]) >> 16                  16 bits, truncated

Each present domain is quantized at its own voltage. ``q_k`` is the highest
``q`` from 0 to 15 with ``n_k * P(q, q) <= a_k``, and 0 when no ``q`` fits.
The tables need not be monotonic, since every ``q`` is compared. Gated
domains get ``q_k = 0``.

Effective budget
~~~~~~~~~~~~~~~~

The budget that the rest of the run must fit is ``E = B`` when the floor
limit is clear and ``E = F`` when it is set. In the second case the
allocations are the floors and their total is ``F``, so the lowering below
still brings the rail-priced power down to the floor sum.

Rail pricing and lowering (rail build)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The four clusters of rail ``g`` (clusters ``4g`` to ``4g+3``) share one
voltage, the highest that any present cluster of the rail needs, so
quantizing a cluster at its own voltage under-reads its power when a sibling
runs faster. In the rail build every price after quantization is taken at
the rail voltage:

.. code-block:: text

   r_g = max(q_j) over the present clusters j of rail g, 0 if none
   C_g = sum of n_j * P(q_j, r_g) over the present clusters j of rail g
   T   = C_0 + C_1 + C_2 + C_3                           22 bits

The P-states are then lowered in up to 15 rounds. Each round is

.. code-block:: text

   M = max(q_k) over the present clusters, 0 if none
   if T > E and M > 0:
       q_k = q_k - 1 for every present cluster with q_k == M
       recompute r_g, C_g and T

Each effective round lowers ``M`` by one, so 15 rounds always reach a state
with ``T <= E`` or with every present cluster at P0. The lowering stops at
the first state that fits, and it removes the highest P-states of all rails
together, which pulls down exactly those rail voltages that the fast
clusters set. The ivr build has no coupling between domains and no
lowering. Its total is ``T = sum of n_k * P(q_k, q_k)``.

Remainder promotion
~~~~~~~~~~~~~~~~~~~

When the floor limit is set, or in manual mode, nothing is promoted.
Otherwise the remainder is ``R = E - T`` (signed), and when ``R < 0`` (which
needs a present domain that sits at P0 with a P0 price above its allocation)
nothing is promoted.

The rotation pointer ``p`` counts runs modulo ``NA``. It is 0 after reset,
the run that starts in ``t0`` uses the value held in ``t0``, and it advances
by one after every run, manual runs included. With one grant an epoch it
therefore advances once an epoch. Domains are ordered by their position
``pos(k) = (k - p) mod NA``, so domain ``p`` comes first and the order wraps.

The effective ceiling of a domain is ``max(floor_mw[k], ceil_mw[k])``, in
line with the water level.

In the ivr build a domain is a candidate when it is present, ``q_k < 15`` and
``n_k * P(q_k+1, q_k+1)`` is at most its effective ceiling. Its increment is

.. code-block:: text

   inc_k = max(0, n_k * P(q_k+1, q_k+1) - n_k * P(q_k, q_k))

In the rail build the increments of the clusters of one rail depend on each
other through the rail voltage. Because promotion takes a prefix of the
candidates (below), every candidate ahead of a promoted one is promoted too,
so each increment is priced with the candidates of its own rail that come
before it already promoted. Rail ``g`` walks its four clusters in order of
``pos``, which is ``4g, 4g+1, 4g+2, 4g+3`` rotated to start at ``p`` when
``p`` lies in rail ``g``, and ascending otherwise:

.. code-block:: text

   s_j = q_j for the four clusters of rail g (after lowering)
   cost = C_g (after lowering)
   for k in the four clusters in pos order:
       if present(k) and s_k < 15:
           s' = s with s'_k = s_k + 1
           r' = max(s'_j) over the present clusters j of rail g
           cost' = sum of n_j * P(s'_j, r') over the present clusters j
           if n_k * P(s_k + 1, r') <= effective ceiling of k:
               candidate(k) = 1
               inc_k = max(0, cost' - cost)
               s = s', cost = cost'
               continue
       candidate(k) = 0, inc_k = 0

A promotion that raises the rail voltage is thereby charged with the whole
rail's rise, and a later cluster of the same rail is charged at the raised
voltage. Only the promoted cluster's own price is compared with its ceiling.
A sibling whose rail-priced power rises with the voltage is not held to its
ceiling, and neither is the rail pricing after lowering.

In both builds a candidate ``k`` is promoted when the sum of the increments
of the candidates at positions up to and including ``pos(k)`` is at most
``R``. The increments are never negative, so this takes the longest prefix
of candidates that fits and stops at the first that does not. Non-candidates
neither stop the promotion nor take a share of ``R``. The target is

.. code-block:: text

   target_k = q_k + promoted_k          present domains
   target_k = 0                         gated domains

The rail-priced total of the targets is then at most ``E``, and the ivr total
at most ``E``, whenever ``R >= 0``.

Manual mode
~~~~~~~~~~~

When ``i_cfg.manual`` is set, ``target_k = manual_target[k]`` for present
domains and 0 for gated ones. The water level, quantization, lowering and
promotion results are not used. ``o_floor_sum`` and ``o_floor_limit`` are
produced as above, ``o_valid`` comes at the same cycle and the pointer
advances.

Checks
~~~~~~

The allocator carries concurrent assertions that ``o_valid`` comes exactly
280 cycles after a run starts and by epoch cycle 700, that no run is in
progress at an epoch boundary, that every gated domain has target P0, and
that the final total (rail-priced in the rail build) is at most ``E``
whenever ``R >= 0`` outside manual mode.
