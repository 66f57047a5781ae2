=============
Formal proofs
=============

We prove the ordering and once-only rules of four units with SymbiYosys: the barrier engine, the recall engine, the watch table, and the group chains of the tracker with their issue arbiter. Each proof has a harness in ``dv/formal`` that instantiates the unit, drives every input port freely and adds the checks. The units use the ``zam_pkg`` sizes directly, so they are built at full size (256 barriers, 4 recall entries, 128 watch entries, 64 tracker entries and 128 slots).

Instead of shrinking the unit, each harness follows one item that the solver picks: one barrier, one line address or one watch entry. The item is held in a register with no reset that keeps its first value, which makes it an arbitrary constant. A proof for the chosen item holds for every item.

The tracker proof keeps the unit at full size and reduces the traffic instead. Pushes go to two fixed slots (37 and 87, which sit in different groups of the issue arbiter) and take entry numbers 0 to 4 only, so a chain holds at most five groups. The other slots and entries are still in the model and never receive a push. The chain unit builds every slot and every entry from the same loop body, so these two slots and five entries stand for the rest. The issue arbiter is exercised only at the positions of the two slots. The concurrent checker covers every slot and entry in simulation.

A chain is a linked list through the entry numbers, so an invariant about two tracked entries would have to cover every entry that can sit between them. The harness therefore keeps, for each of the two slots, a queue of the head entries of its groups in link order and a count of the groups it owes. A push appends to the queue, and an issue of the slot removes the oldest entry. The queues are written without reference to the chain registers.

The register-file macros are replaced by models for the proofs:

- ``zam_fv_macros.sv`` returns any value on every read. The barrier proof then covers any stored count and target, so it does not depend on the counting being right.
- ``zam_fv_macros_kept.sv`` keeps one row, chosen like the tracked item, and returns any value for the others. The watch proof tracks the entry of that row, so the wake event can be compared with the arm that wrote it.

Yosys reads the RTL with ``read_slang --no-implicit-memories``. With memory inference on, the per-entry arrays of the watch table become memories with one write port per entry, and the formal model grows past a million gates.

Properties
==========

Each property is an immediate assertion over the harness state and the ports in the current cycle. The harness counts what is owed (a release, an answer or a wake) from the handshakes and checks every outgoing handshake against it.

.. list-table::
   :header-rows: 1
   :widths: 18 22 60

   * - Proof
     - Unit
     - Property
   * - ``barrier_release``
     - ``zam_barrier``
     - Every release of the tracked barrier is owed by a completion and carries that completion's generation. A completion never finds its own generation still owed. When both generations are owed, the older leaves first.
   * - ``recall_answer``
     - ``zam_recall_engine``
     - An answer on ``rcs`` for the tracked line needs an unanswered recall of that line on ``rcq``, so each recall gets at most one answer with its own address. While the recall is open, exactly one engine entry holds the line and shows it on ``recall_block_valid_o`` and ``recall_block_addr_o``, so the recall is never lost.
   * - ``watch_wake``
     - ``zam_watch_table``
     - A wake from the tracked entry leaves only when the entry is armed, was marked by a write, recall or eviction of its slot after the arm, and had its WAIT response taken. It leaves once, with the requester ID, transaction ID and line address of the arm and the reason of the first mark.
   * - ``tracker_order``
     - ``zam_tracker_chain`` with ``zam_tracker_issue``
     - An issue takes the oldest group that its slot owes, so the groups of a slot issue in the order they were linked and each one issues once. A slot has a chain exactly while it owes groups, and its chain is a single group exactly while it owes one, so no group is lost.

The completion of a barrier is taken from the update stage of the engine (``complete`` and ``update_req_q``), because no port shows it in the cycle it happens. The watch proof identifies the entry of an arm by the RAM write and the entry of a wake by the index in the output queue head. The tracker proof takes pushes and issues at the ports of the chain unit, which the tracker connects to its append stage (A2) and its issue arbiter. Everything else is matched at the ports.

Environment
-----------

The harnesses constrain the inputs only where the unit relies on a rule of its neighbours:

- Reset is asserted in the first cycle and can be asserted again at any time.
- The tracked barrier is never cleared. A clear drops its owed releases by design, and the bound checker covers clears in simulation.
- The home node recalls a line again only after the previous recall of that line has been answered.
- The entry of an armed WAIT is not armed again before its response is taken.
- A push into a chain takes an entry that heads no group, because ingress hands out free entries only and an entry is freed after its response. A push and a join do not happen in the same cycle. Every push goes to one of the two tracked slots and uses an entry number below 5.

The directory state, tags, slot states, recall blocks, bubble and refill-read requests, held fill lanes, retires, join fields, in-flight flags, bank ready and data signals, write-back acknowledges and all ready inputs are free in every cycle.

Induction helpers
-----------------

The proofs use k-induction, which needs the checked properties to be inductive. Each harness therefore also asserts a few invariants that tie its own bookkeeping to the unit state (the pending release flops of the barrier, the entry states and answer register of the recall engine, the entry flops, RAM row, read stage and output queue of the watch table, the head, tail and next pointers and the ready flops of the tracker, checked against its queues). These helpers are proved along with the properties. They refer to internal names, so a change to those registers needs the helpers updated, while the properties themselves stay at the ports.

Results
=======

``make formal`` runs ``dv/formal/run.sh build/formal``. The script runs the proofs two at a time, stops each after 420 seconds and writes ``build/formal/report.txt``. It fails when a tool is missing, when sby reports anything other than PASS, or when a pass is not a complete k-induction or PDR proof. A time-out or an undecided induction step is a failure. We ran the script once on a copy whose barrier proof is undecided and once without ``yices-smt2`` on the path, and it failed both times.

.. list-table::
   :header-rows: 1
   :widths: 22 18 12 28 20

   * - Proof
     - Engine
     - Result
     - Depth
     - Time (s)
   * - ``barrier_release``
     - smtbmc yices
     - PASS
     - k-induction, k = 3, unbounded
     - 18
   * - ``recall_answer``
     - smtbmc yices
     - PASS
     - k-induction, k = 3, unbounded
     - 17
   * - ``watch_wake``
     - smtbmc yices
     - PASS
     - k-induction, k = 3, unbounded
     - 70
   * - ``tracker_order``
     - smtbmc yices
     - PASS
     - k-induction, k = 1, unbounded
     - 43

The times are from one run of the script, which took 91 seconds of wall time on a shared machine with a load average above 20. We first tried ``abc pdr`` without the helpers. The barrier proof had not converged after six minutes, so the proofs were moved to k-induction.

The tracker proof does not finish with full traffic. With pushes to any slot and any of the 64 entries, the induction step was still running after 23 minutes with yices and after 7 minutes with bitwuzla, and ``abc pdr`` had proved none of the outputs after 13 minutes. We then reduced the traffic and stopped the undecided runs by hand. The machine had a load average above 20 throughout. Every run below used the queue helpers except the first, which kept the rank record of the earlier harness.

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Slots that receive pushes
     - Entries
     - Result
   * - two, chosen by the solver
     - 64
     - induction undecided after 10 minutes
   * - one, fixed
     - 64
     - induction undecided after 10 minutes
   * - two, fixed
     - 8
     - induction undecided after 5 minutes
   * - two, chosen by the solver
     - 4
     - induction undecided after 5 minutes
   * - two, fixed
     - 4
     - PASS in 22 seconds
   * - two, fixed
     - 5
     - PASS in 49 seconds
   * - two, fixed
     - 6
     - PASS in 162 seconds
   * - three, fixed (two of them in one arbiter group)
     - 5
     - PASS in 276 seconds

We keep two slots and five entries, which leaves the proof well inside the time limit when it shares the machine with the other proofs. A cover run of the same harness (depth 14) reaches a slot with five queued groups that issues, both slots holding two or more groups while one issues, and a push into a slot in the cycle that it issues with one and with three groups queued.

Fault checks
------------

Each proof was run once on a copy of its unit with one planted fault, to show that it can fail. The bounded runs start from reset, so each failure below is a real trace.

.. list-table::
   :header-rows: 1
   :widths: 18 42 40

   * - Proof
     - Fault in the copy
     - Outcome
   * - ``barrier_release``
     - ``older_generation`` picks the current generation instead of the older one
     - ``a_older_first`` fails at step 6 (``abc bmc3``, depth 12)
   * - ``recall_answer``
     - ``answer_pending`` no longer masks the entry already in the answer register, so it can be answered twice
     - The k-induction proof fails (``h_answer_entry`` in the induction step). Bounded assertion runs did not get past step 5 within 300 seconds, so the violation was searched as a cover point instead (``smtbmc yices``, cover mode, depth 10). An answer for the tracked line with no open recall is reached at step 6.
   * - ``watch_wake``
     - ``drain_request`` drops the ``accepted_q`` term, so a wake can leave before the WAIT response
     - ``h_queued`` fails at step 4 (``abc bmc3``, depth 10). With that helper removed from the copy, ``a_wake_owed`` fails at step 5.
   * - ``tracker_order``
     - ``zam_tracker_chain`` keeps the old head when a slot pops and pushes in the same cycle, so the issued group issues again
     - ``a_issue_head`` fails at step 5 with the helpers removed from the copy (``smtbmc yices``, depth 10). With the helpers, ``h_slot_good`` fails at step 5, and the k-induction run fails in its induction step. The concurrent checker catches the fault in the tracker unit tests, where 14 of 17 tests fail on ``a_issue_head`` or ``a_chain_single``.

Concurrent checkers
===================

Each property also has a concurrent SVA version in a checker bound to its unit. The checkers follow every item at once instead of one tracked item, and they allow barrier clears. They are listed in ``rtl/zam_chk.f``, so they run in every top-level test, and in the unit tests of the barrier engine, the recall engine, the watch table and the tracker, all built by Verilator with ``--assert``.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Checker
     - Assertions
   * - ``rtl/chk/zam_barrier_release_chk.sv``
     - ``a_release_owed``, ``a_release_older_first``. A clear drops what is owed except a release already offered, and the barrier may complete the same generation again before that release is taken, so up to two releases of one generation are counted.
   * - ``rtl/chk/zam_recall_answer_chk.sv``
     - ``a_recall_room``, ``a_answer_owed``, ``a_open_held``
   * - ``rtl/chk/zam_watch_wake_chk.sv``
     - ``a_arm_free``, ``a_wake_owed``, ``a_wake_fields``
   * - ``rtl/chk/zam_tracker_order_chk.sv``
     - ``a_push_free``, ``a_issue_head``, ``a_chain_owed``, ``a_chain_single``. The checker covers every slot and entry with a record of each group head (owner slot and rank, the number of groups linked ahead of it), and an issue must take rank zero. It is bound to ``zam_tracker_chain``.

Open items
==========

- At most one release, answer or wake is proved, together with the invariants that keep the owed item alive. That the item is eventually delivered is a liveness property and is not proved. The latency tests of the barrier engine and the recall engine cover it in simulation.
- The tracker proof covers two fixed slots and five entries. Larger configurations were undecided after five minutes, so the full size rests on the concurrent checker in simulation.
- The tracker proof starts at the push into a chain and ends at the issue. The append stage (A1 and A2, where each accepted op becomes one link), the member lists of merged groups and the pass stage up to the retire are outside it. The tracker checker covers them in simulation (``a_append_on_link``, ``a_append_free_entry``, ``a_pass_members_live``).
- Issue order is stated per slot. It gives the order per line only while every op of the line links into the slot that holds the line. That rests on the directory lookup of the append stage and is checked in simulation only (``a_link_hit_slot``, ``a_one_line_one_slot``).
- The fill engine proof (no ReadUnique on ``lrq`` for a line the unit holds or that sits in the pending write-back table) is not written. The held part depends on the directory in the line buffer, so it needs a harness that models the directory, or one that contains both units.
