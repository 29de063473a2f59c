Formal proofs
=============

We prove the lock arbiter and the global sequencer with SymbiYosys, each in its
own harness under ``formal/``. A harness drives the unit's inputs freely within
the assumptions below and keeps a small shadow model of the requests and
tenures, so every property is a single expression over the unit's outputs and
the shadow. The proofs are unbounded (abc pdr) and the cover run is bounded, and
``formal/run.sh`` runs them all.

Sizes
-----

The arbiter is built with ``NUM_SOCKETS = 2``, which gives 32 slots. Only
clusters 0 and 1 of each socket send ``LockReq``, so four requesters compete
and the grant bound checked is four takes. The slot logic is the full 32-slot
array, and the restriction is on the inputs only. The sequencer is built with
``NUM_SOCKETS = 2``, and its ``init_limit`` input is kept below 16 (see
Assumptions).

The two-bank arbiter has its own harness (``pls_arb_banks_fv``), read with
``PLS_MAX_SOCKETS = 8``. It is built with ``NUM_SOCKETS = 8`` and ``SLOTS = 16``,
which gives two slots per socket and eight per bank, and with ``WAIT_W = 2``, so
a wait count saturates at three takes. The input restrictions are as follows.

* In ``arb_banks_bound`` only sockets 0 and 4 send ``LockReq``, so two
  requesters per bank compete and the grant bound checked is four takes.
* In ``arb_banks_order`` and ``arb_banks_cover`` sockets 0, 1, 4 and 5 send, so
  four requesters per bank compete. Requests carry tenants 0 to 3, and the
  eligibility of those four tenants is free in every cycle.

Results
-------

================ =================== =========================================================
proof            unit                property
================ =================== =========================================================
arb_bound        ``pls_arb``         With every tenant eligible, a queued request is taken
                                     within four takes of its arrival, and ``pick_valid`` is
                                     raised within two cycles while a request is queued and
                                     none is taken.
arb_bound        ``pls_arb``         ``pick_valid`` names a queued requester with the tenant
                                     and class of its ``LockReq``, never the requester taken
                                     in the previous cycle.
arb_pick         ``pls_arb``         The same pick properties with free eligibility. The
                                     picked tenant was eligible two cycles earlier.
arb_banks_bound  ``pls_arb``         With every tenant eligible, a queued request is taken
                 (two banks)         within four takes of its arrival, and ``pick_valid`` is
                                     raised within two cycles while a request is queued and
                                     none is taken. ``pick_valid`` names a queued requester
                                     with the tenant and class of its ``LockReq``, never the
                                     requester taken in the previous cycle.
arb_banks_order  ``pls_arb``         The pick properties with free eligibility, where the
                 (two banks)         picked tenant was eligible three cycles earlier. At a
                                     ``take`` no request whose tenant was eligible then has
                                     waited more takes than the pick, counting to the
                                     saturation value only. An unsaturated pick never passes
                                     a saturated request of the other bank. An equal nonzero
                                     count in the other bank means the pick's bank did not
                                     have the last ``take``.
arb_banks_cover  ``pls_arb``         Cover, depth 20. A saturated pick against an unsaturated
                 (two banks)         head of the other bank, and a saturated pick against a
                                     saturated head, won by each bank. All four are reached
                                     in 14 cycles.
seq_holder       ``pls_quiesce_seq`` ``take`` is raised only while ``pick_valid`` is high and
                                     the phase is ``PhaseIdle``, and never twice before the
                                     ``StopReq`` of the first.
seq_holder       ``pls_quiesce_seq`` Every ``StopReq`` sent follows the ``Resume`` of the
                                     previous one.
seq_holder       ``pls_quiesce_seq`` Without the peer's ``InitAck``, the init phase ends only
                                     once it has lasted ``init_limit`` cycles from the first
                                     cycle after reset, taking the limit shown in the phase's
                                     last cycle. Proved for ``init_limit`` below 16 only.
seq_holder       ``pls_quiesce_seq`` The init phase is followed by ``Flush`` if the peer's
                                     ``InitAck`` did not come or one carried ``debt`` (one
                                     taken in the phase's last cycle included), and by
                                     ``Resume`` otherwise. Before the init phase's broadcast
                                     ``Resume`` no ``StopReq``, ``Grant``, ``Abort`` or
                                     ``Resume`` to a single socket is sent.
seq_holder       ``pls_quiesce_seq`` An epoch whose ``Grant`` was queued and whose holder's
                                     socket then restarted or lost its link, with no
                                     ``Unlock`` and no committed ``AbortAck`` from that
                                     socket taken, ends in ``Resume`` only in a cycle after
                                     ``holder_clear`` was high.
seq_holder       ``pls_quiesce_seq`` When the peer restarts or loses its link during a flush
                                     that is never aborted, that flush ends in ``Resume``
                                     only after a ``Flush`` sent to the peer and a
                                     ``FlushAck`` from it taken after that, or after an
                                     expiry of the flush watchdog. The peer is assumed to
                                     send no ``FlushAck`` before that ``Flush``.
================ =================== =========================================================

As a check on the harness, the grant bound tightened to three takes fails in
ten cycles. A copy of the sequencer whose init phase ends one cycle early
(``init_count_q + 1 >= init_limit``) fails the init property at step 5. A copy
that never flushes after the init phase fails at step 3, one that ignores
``holder_clear`` fails at step 13, and one that keeps a restarted peer's
``FlushAck`` during a flush that is never aborted fails the flush property at
step 5. The
two-bank harness was checked the same way on altered copies:

* the grant bound of ``arb_banks_bound`` tightened to three takes fails at step 15,
* a tie given to the bank of the last ``take`` fails ``arb_banks_order`` at step 8,
* a wait count that wraps instead of saturating fails ``arb_banks_order`` at
  step 18.

A wait count of zero is left out of the tie check, because such a request may
have arrived after the pick was computed.

Equivalence
-----------

The link straps and the relay's controls must leave the messenger of the
default build as it was. ``make equiv`` proves with eqy that ``pls_xmsg`` at two
and at four sockets, with ``link_peers``, ``restart_links`` and
``hold_init_ack`` at 0, is equivalent to the messenger of commit ``3f10338``.
Both are read through the flat-port wrapper ``pls_xmsg_eqy`` and flattened, and
eqy cuts them at the nets whose names they share. Each partition is proved by
SAT induction of depth 5, with SymbiYosys at depth 4 as the fallback.

A net that carries two names in one design and is two nets in the other would
give a partition two free inputs where there is one signal, and the partition
would fail although the designs agree. The resets below the wrapper (a gate of
the wrapper's reset in the new design) and the transmit half's ``go_down`` and
``restart`` (one net before the relay could restart a link) are therefore left
unmatched, and they are proved inside the partitions that read them.

============ ========== ========== ========================
proof        partitions result     eqy wall time, two jobs
============ ========== ========== ========================
``xmsg_s4``  4,884      equivalent 4 minutes 17 s
``xmsg_s2``  2,689      equivalent 2 minutes 47 s
============ ========== ========== ========================

Every partition closed by SAT induction, and the fallback was never used. The
whole target took 12 minutes 46 s on a shared machine. As a check on the
harness, a copy whose ``InitAck`` to the master waits for a busy executor
instead of an idle one fails at two sockets in the partition of that hold.

These two proofs held on the RTL before the restart rules of the master. The
rules add ``link_limit`` to every lock message, fence the link to the master
from its ``Init`` until the ``InitAck`` leaves, and carry ``committed`` and
``debt`` in ``InitAck``, so the messenger is no longer equivalent to commit
``3f10338``. The pairs of the messenger, the stop controller and the recovery
unit were taken out of ``make equiv`` with those rules, which leaves the
register file's pair and the arbiter's below.

The one-bank arbiter is built from the bank logic with one bank, and it must
behave as before cycle for cycle. ``make equiv`` proves ``pls_arb`` at two and
at four sockets equivalent to the arbiter of commit ``a28f75b``, read through
the wrapper ``pls_arb_eqy``. The old design kept its one-bank state in the
generate branch ``g_one_bank``, and the new one keeps it at the top of the
unit, with the age matrix and the oldest reduction in the bank instance. The
wrapper's match rules (``pls_arb_eqy.match``) pair those nets by name across
the two hierarchies, because unpaired age pairs would leave every partition
that reads them with free state. The slot ranks stay unpaired, since the new
design packs them in the opposite order.

============ ========== ========== ========================
proof        partitions result     eqy wall time, two jobs
============ ========== ========== ========================
``arb_s4``   7,564      equivalent 14 minutes 22 s
``arb_s2``   2,620      equivalent 4 minutes 2 s
============ ========== ========== ========================

Every partition closed by SAT induction. As a check on the harness, a copy
whose one-bank pick is also withheld on a drop of any socket fails at two
sockets in the partition of ``pick_valid_d``.

Assumptions
-----------

Arbiter:

* Reset is asserted in the first cycle only. The unit is the master (socket 0).
* Each source socket delivers only ``LockReq`` messages from its own socket, with
  a legal class, and a requester sends a new one only after its last was taken.
* ``take`` is raised only while ``pick_valid`` is high.
* No drops and no ``Deny`` (``deny`` is zero).

Two-bank arbiter:

* As for the arbiter, with the sending sockets and tenants given under Sizes.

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
* The two-bank grant bound with more than two requesters per bank. abc pdr did
  not finish within 400 s with four per bank (3-bit and 4-bit counts), nor
  within 15 minutes with eight per bank, so the bound at those sizes rests on
  the order properties of ``arb_banks_order`` and on the unit tests at 128
  slots.
* Drops, ``Init`` and ``Deny`` in the two-bank arbiter, and its 64-slot banks.
* The pick against the current cycle's eligibility. The arbiter samples
  eligibility and registers its pick, so a tenant that has just become
  ineligible can still be offered and taken for two cycles, or three with two
  banks.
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
  init floor is built in ``pls_ras``, outside the harness, and is checked only
  in simulation by the sequencer's bound checker.
* The timing of ``holder_clear``. It is a free input of the harness, and the
  count behind it is checked in simulation by the recovery unit's bound
  checker.
* The end of the flush that follows the init phase, which rests on the flush
  watchdog outside the harness.
