Formal proofs
=============

We prove the lock arbiter and the global sequencer with SymbiYosys, each in its
own harness under ``formal/``. A harness drives the unit's inputs freely within
the assumptions below and keeps a small shadow model of the requests and
tenures, so every property is a single expression over the unit's outputs and
the shadow. All three proofs are unbounded (abc pdr) and ``formal/run.sh`` runs
them.

Sizes
-----

The arbiter is built with ``NUM_SOCKETS = 2``, which gives 32 slots. Only
clusters 0 and 1 of each socket send ``LockReq``, so four requesters compete
and the grant bound checked is four takes. The slot logic is the full 32-slot
array, and the restriction is on the inputs only. The sequencer is built with
``NUM_SOCKETS = 2``, and its ``init_limit`` input is kept below 16 (see
Assumptions).

Results
-------

============ =================== =========================================================
proof        unit                property
============ =================== =========================================================
arb_bound    ``pls_arb``         With every tenant eligible, a queued request is taken
                                 within four takes of its arrival, and ``pick_valid`` is
                                 raised within two cycles while a request is queued and
                                 none is taken.
arb_bound    ``pls_arb``         ``pick_valid`` names a queued requester with the tenant
                                 and class of its ``LockReq``, never the requester taken
                                 in the previous cycle.
arb_pick     ``pls_arb``         The same pick properties with free eligibility. The
                                 picked tenant was eligible two cycles earlier.
seq_holder   ``pls_quiesce_seq`` ``take`` is raised only while ``pick_valid`` is high and
                                 the phase is ``PhaseIdle``, and never twice before the
                                 ``StopReq`` of the first.
seq_holder   ``pls_quiesce_seq`` Every ``StopReq`` sent follows the ``Resume`` of the
                                 previous one.
seq_holder   ``pls_quiesce_seq`` Without the peer's ``InitAck``, the init phase ends only
                                 once it has lasted ``init_limit`` cycles from the first
                                 cycle after reset, taking the limit shown in the phase's
                                 last cycle. Proved for ``init_limit`` below 16 only.
============ =================== =========================================================

As a check on the harness, the grant bound tightened to three takes fails in
ten cycles. A copy of the sequencer whose init phase ends one cycle early
(``init_count_q + 1 >= init_limit``) fails the init property at step 5.

Assumptions
-----------

Arbiter:

* Reset is asserted in the first cycle only. The unit is the master (socket 0).
* Each source socket delivers only ``LockReq`` messages from its own socket, with
  a legal class, and a requester sends a new one only after its last was taken.
* ``take`` is raised only while ``pick_valid`` is high.
* No drops and no ``Deny`` (``deny`` is zero).

Sequencer:

* Reset is asserted in the first cycle only. The unit is the master (socket 0).
* A message on receive port ``s`` carries source socket ``s``, and only ports
  below ``NUM_SOCKETS`` are used. Message types, epochs, the pick, ``abort_req``,
  ``link_up`` and ``tx_ready`` are otherwise free.
* ``init_limit`` is below 16 in every cycle and otherwise free, so it may change
  during the init phase. The bound is there because the proof did not close
  at the full 20-bit width. With the assumption removed and the harness counter
  widened to 21 bits, ``sby seq_holder.sby prove`` had no result when the 900 s
  limit of ``formal/run.sh`` stopped it, which is no proof.

Not proved
----------

* ``Init``, slot drops and ``Deny`` in the arbiter.
* The bound with the full 64 requesters, and the bound under weighted budgets,
  where it does not hold.
* The pick against the current cycle's eligibility. The arbiter samples
  eligibility and registers its pick, so a tenant that has just become
  ineligible can still be offered and taken for two cycles.
* The sequencer at four sockets, and anything past the single holder (stop,
  flush and abort ordering, the watchdogs and the tenure count).
* The init property at an ``init_limit`` of 16 or more, and the other half of
  the rule, that the init phase does end once the limit has passed. A sequencer
  whose init counter stands still in the init phase keeps the master there and
  still passes the proof.
* The rule that the init phase lasts at least the tail floor even when every
  peer has answered. No property bounds the phase once the peer's ``InitAck``
  has come.
* The value of ``init_limit`` itself. The larger of ``init_timeout`` and the
  tail floor is built in ``pls_ras``, outside the harness, and is checked only
  in simulation by the sequencer's bound checker.
