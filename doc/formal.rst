#############
Formal proofs
#############

We prove three properties of the slice with SymbiYosys, each on the smallest
unit that holds it, and check the same three as concurrent assertions in every
top-level simulation. The proofs run at four trackers (two MSHRs and two
WBBs). The SF proof is on the P3 and P4 logic of the tag pipe at the pnr size
(``LLC_SETS`` = 256), which is the smallest geometry the interface
specification allows.

``make formal`` runs the proofs one at a time and fails unless every one
reports PASS. A failed, undecided, crashed or timed-out proof is a failure,
unless ``formal/known_issues.txt`` lists it with its reason. Such a proof is
still run and reported, but it does not fail the target.
Logs and traces go to ``build/formal``. ``make formal-faults`` applies each
planted fault of ``formal/faults`` to a copy of ``rtl/`` and expects its proof
to fail.

Proof size
==========

Compiling with ``NB_FORMAL_TRACKERS`` defined gives ``nb_pkg`` two MSHRs
(IDs 0 and 1) and two WBBs (IDs 2 and 3). Write-back intake then keeps one
WBB back instead of four, so that a WriteBack can still take a WBB while a
spare remains for a victim. Tracker IDs keep their product width. Without the
define the package is unchanged, so no product build sees the small size.

Properties
==========

.. list-table::
   :header-rows: 1
   :widths: 16 34 22 28

   * - Proof
     - Property
     - Unit and harness
     - Method
   * - ``sf_holder``
     - A core that a valid SF entry lists leaves the presence vector only by
       its own WriteBack or EvictNotice, by a cleanup pass for that core, by a
       SnpInvalidate that the pass sends it, or by the back-invalidation WBB
       that the pass creates for the entry's line.
     - ``nb_tag_lookup`` and ``nb_decide``,
       ``formal/nb_sf_holder_formal.sv``
     - k-induction (``smtbmc yices``). The logic has no state, so one step
       decides it for every input.
   * - ``trk_line``
     - At most one live tracker per line. A tracker is live from the P4 pass
       that takes effect (a plan without retry, or creation at P4) until it
       retires, except a WBB whose plan only moves its data to memory or the
       data array.
     - ``nb_trackers``, ``formal/nb_trk_formal.sv``
     - bounded, 18 steps from reset (``abc bmc3``)
   * - ``trk_bound``
     - A tracker that heads its chain retires within ``LIFE_MAX`` = 128 cycles
       of allocation or of being woken, under the fair environment below.
     - ``nb_trackers``, ``formal/nb_trk_formal.sv``
     - ``abc pdr`` (unbounded), not decided

The first proof covers the decision for every operation, SF and LLC row and
busy mask that the assumptions allow. It does not cover the P5 write or the
set-conflict squash that keeps a row from being read stale, because those
belong to the pipe around it.

Assumptions
===========

The SF harness assumes rows as the specification's invariants leave them: an
invalid entry is all zero, a valid entry has at least one holder, a tag sits
in at most one way of its set, and X means exactly one holder. A pass that
holds a tracker carries its record's line and core. Uncorrectable tag and SF
errors are tied off, because an SF double-bit error drops the entry by design
(see Errors in the interface specification).

The tracker harness replaces the arbiter, tag pipe, ingress, memory port,
line buffer, egress, modify step and I/O port with free inputs that obey the
following rules.

* Lines are four addresses in two sets. Every line operation lands in one of
  them, so chains, victims and set conflicts all happen.
* P0 takes a free MSHR for a core, I/O or maintenance operation, grants a
  pass only to a tracker that asks for one, and takes the spare WBB only when
  it is offered and not taken by write-back intake in the same cycle.
* P1 follows one cycle after P0. An operation whose set is held by an
  operation in P2 to P5 is squashed, and so is a stale re-pass. An operation
  whose line hits in the CAM is linked behind the tail, except that a
  ReadShared or ReadUnique may proceed with a forward when the CAM reports
  that the tail can forward.
* P4 follows three cycles after P1 and gives the pass's tracker a plan from
  the decisions-by-flow table of the microarchitecture, chosen freely among
  the rows that fit the operation. A spare WBB becomes a dirty LLC victim or
  a back-invalidation of another line in the same set, or is freed. A victim
  line never has a tracker that owns its LLC way, and a back-invalidated line
  never has a live tracker, because such ways are busy.
* A snoop answer, CompAck, bank fill, bank write, copy, memory read or write
  completion, DAT completion, modify load or completion and I/O release comes
  only for work that was asked for. A SnpInvalidate is answered with
  ``final_shared`` clear, and only an answer with data can be dirty. CompAck
  follows a DAT, an UpgradeGrant or a hit DAT of a plan that waits for it.

For ``trk_bound`` the environment is also fair. Every ready is low for fewer
than ``RESP_MAX`` = 4 cycles in a row, a tracker that is owed an answer or a
completion gets one within ``RESP_MAX`` cycles, a tracker that asks for a
pass proceeds or links at P1 within ``GRANT_MAX`` = 24 cycles, and a tracker
is never asked to retry. A retry waits for some other tracker to retire, so
it would put one lifetime inside another. At four trackers a retry needs a
partition mask of fewer than four ways, because that is the only way every
candidate can be busy. ``GRANT_MAX`` leaves room for four trackers
of one set to pass one after another, since same-set passes are five cycles
apart. Time spent waiting in a chain is not counted, because the tracker ahead
is itself bounded, so a request behind three others retires within
4 x ``LIFE_MAX`` cycles of its allocation.

``LIFE_MAX`` comes from the longest flows. An atomic that snoops an owner
needs about 4 cycles to reach P4, up to 36 for its snoops (eight SNPs of four
trackers share the channel), 12 for a memory read, 8 for the modify step, 12
for its DAT, 27 for the data pass and 12 for the write, which is 111 cycles.
A ReadShared that snoops an owner and then runs a cleanup pass comes to about
110. We round up to 128.

Results
=======

.. list-table::
   :header-rows: 1
   :widths: 16 24 60

   * - Proof
     - Result
     - Notes
   * - ``sf_holder``
     - PASS, k-induction
     - 30 s wall time (``make formal``, otherwise idle machine)
   * - ``trk_line``
     - no failure in 18 steps from reset, bounded
     - ``abc pdr`` ran for 30 minutes on a loaded machine without closing the
       proof, so ``make formal`` runs the bounded check. ``abc bmc3``
       finished its 18th step after about 460 s of solver time on the loaded
       machine and in 252 s of wall time on a quieter one (``make formal``).
       Deeper steps grew by about three times each.
   * - ``trk_bound``
     - not decided
     - ``abc pdr`` stopped at its 900 s limit without a result. The proof is
       listed in ``formal/known_issues.txt``. A violation needs a trace longer
       than ``LIFE_MAX``, far past the depth a bounded run reaches, so only an
       unbounded proof can decide it.

The cover task of ``formal/trk_line.sby`` asks for a link, a forward, a
back-invalidation, a wake-up after a snooped tracker retires, and two live
trackers of different lines in one set, to show that the assumptions leave
those events reachable. It has not been run yet, so the harness is not shown
to be free of over-constrained corners beyond what the planted faults show.

Simulation checkers
===================

The same properties are written as concurrent assertions and bound into the
product through ``rtl/nb_llc_chk.f``, so every top-level test checks them at
the full tracker count.

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - Assertion
     - Checker, bound into
     - Checks
   * - ``a_sf_keeps_holders``
     - ``nb_sf_holder_chk``, ``nb_tag_pipe``
     - the SF holder rule at every P4 without an SF double-bit error
   * - ``a_one_live_per_line``
     - ``nb_trk_props_chk``, ``nb_trackers``
     - the line rule over all 80 trackers
   * - ``a_head_retires``
     - ``nb_trk_props_chk``, ``nb_trackers``
     - a tracker at the head of its chain retires within 4,096 cycles

The simulation limit is looser than ``LIFE_MAX`` because the testbench's
memory model and backpressure are not the fair environment of the proof.

Planted faults
==============

Each fault is a deliberate test bug, kept as a patch in ``formal/faults`` and
applied only to a copy by ``make formal-faults``.

.. list-table::
   :header-rows: 1
   :widths: 20 40 14 26

   * - Fault
     - Change
     - Proof
     - Result (``make formal-faults``)
   * - ``sf_evict_any_core``
     - an eviction keeps the evicting core and drops every other holder
       (``nb_decide``)
     - ``sf_holder``
     - FAIL as expected, 20 s
   * - ``cam_skips_head``
     - the P1 CAM matches only trackers that are blocked, so a line's head is
       missed (``nb_trk_cam``)
     - ``trk_line``
     - FAIL as expected at step 12, 158 s
   * - ``ack_ignored``
     - CompAck never reaches the tracker table (``nb_trackers``)
     - ``trk_bound``
     - not run, because the proof itself is not decided
