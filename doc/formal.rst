=============
Formal proofs
=============

We prove the ordering and once-only rules of four units with SymbiYosys: the barrier engine, the recall engine, the watch table, and the group chains of the tracker with their issue arbiter. A fifth harness covers the ReadUnique rules of the fill engine. Each proof has a harness in ``dv/formal`` that instantiates the unit, drives every input port freely and adds the checks. The units use the ``zam_pkg`` sizes directly, so they are built at full size (256 barriers, 4 recall entries, 128 watch entries, 64 tracker entries and 128 slots).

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
     - An answer on ``rcs`` for the tracked line needs an unanswered recall of that line on ``rcq``, so each recall gets at most one answer with its own address. While the recall is open, exactly one engine entry holds the line and shows it on ``recall_block_valid_o`` and ``recall_block_addr_o``, so the recall is never lost. Every slot release comes exactly one cycle after a write-back handoff, names the slot of that handoff and carries the tracker's busy bit of the slot in the release cycle as its refill.
   * - ``watch_wake``
     - ``zam_watch_table``
     - A wake from the tracked entry leaves only when the entry is armed, was marked by a write, recall or eviction of its slot after the arm, and had its WAIT response taken. It leaves once, with the requester ID, transaction ID and line address of the arm and the reason of the first mark.
   * - ``tracker_order``
     - ``zam_tracker_chain`` with ``zam_tracker_issue``
     - An issue takes the oldest group that its slot owes, so the groups of a slot issue in the order they were linked and each one issues once. A slot has a chain exactly while it owes groups, and its chain is a single group exactly while it owes one, so no group is lost.
   * - ``fill_unique``
     - ``zam_fill_victim``, ``zam_fill_table`` and ``zam_fill_mshr``
     - A ReadUnique offered on ``lrq`` for the tracked line needs a victim grant or refill of the line that has not yet sent one, so a fill is requested once per miss. While it is offered, no way holds the line valid or draining, no earlier ReadUnique of the line still waits for its last beat, and no pending-write-back entry holds the line.

The completion of a barrier is taken from the update stage of the engine (``complete`` and ``update_req_q``), because no port shows it in the cycle it happens. The watch proof identifies the entry of an arm by the RAM write and the entry of a wake by the index in the output queue head. The tracker proof takes pushes and issues at the ports of the chain unit, which the tracker connects to the link cycle of its append stage (A3) and to its issue arbiter. Everything else is matched at the ports.

Environment
-----------

The harnesses constrain the inputs only where the unit relies on a rule of its neighbours:

- Reset is asserted in the first cycle and can be asserted again at any time.
- The tracked barrier is never cleared. A clear drops its owed releases by design, and the bound checker covers clears in simulation.
- The home node recalls a line again only after the previous recall of that line has been answered.
- The entry of an armed WAIT is not armed again before its response is taken.
- A push into a chain takes an entry that heads no group, because ingress hands out free entries only and an entry is freed after its response. A push and a join do not happen in the same cycle. Every push goes to one of the two tracked slots and uses an entry number below 5.

The directory state, tags, slot-valid flags, recall blocks, bubble and refill-read requests, held fill lanes, retires, join fields, in-flight flags, bank ready and data signals, write-back acknowledges and all ready inputs are free in every cycle.

Induction helpers
-----------------

The proofs use k-induction, which needs the checked properties to be inductive. Each harness therefore also asserts a few invariants that tie its own bookkeeping to the unit state (the pending release flops of the barrier, the entry states and answer register of the recall engine, the entry flops, RAM row, read stage and output queue of the watch table, the head, tail and next pointers and the ready flops of the tracker, checked against its queues). These helpers are proved along with the properties. They refer to internal names, so a change to those registers needs the helpers updated, while the properties themselves stay at the ports.

Fill engine harness
-------------------

The fill engine proof runs on the victim stage, the pending-write-back table and the MSHR file, connected as in ``zam_fill_engine``. Fill staging and write-back staging carry data and residency events only, so they are left out, and the harness drives their events. The units run at full size (128 slots, 32 MSHRs, 32 table entries), because their sizes come from ``zam_pkg``.

The harness tracks one line address. Only the eight ways of its set can hold the line, so the harness keeps its own directory for these ways, written by the allocation, filling, ready, drain and release events with the state rules of the line buffer directory. Every other set shows a free state and tag in every cycle. The harness also follows the line from the ports: a victim grant or refill of the line owes one ReadUnique, and an accepted ReadUnique stays open until its last beat is taken.

Victim choice works from snapshots of two candidate sets taken in the cycle before the request. The harness drives the look-ahead ports as the tracker drives them. In every cycle it names a held set and a next set, each with its valid bit, and an ``advance`` bit, and registers the set that the op in A2 will have in the next cycle (the next set when A2 advances, the held set otherwise). Appends, frees and the sets themselves are free, except where a victim request pins them.

The inputs are constrained as follows:

- A victim request in the tracked set misses in the directory.
- A victim request has its set named in the cycle before, and is named again as the held set. A2 advances exactly when the request is granted.
- The LLC sends beat 0 and then beat 1 for every accepted ReadUnique, and the two fill lanes never carry one tag in the same cycle. An acknowledge names a valid table entry.
- Fill staging marks a slot ready only while it is filling and no MSHR holds it.
- The recall engine drains only a valid slot, and never in the cycle that slot is allocated or in the cycle before, because it blocks the line before the drain and victim choice masks a blocked way from its snapshot on. It releases only a draining slot, writes back only a line it is draining and that has no table entry, and asks for a refill only for a slot released with refill, with that slot's line address.

The helpers of this proof place every way of the tracked set in at most one step of the fill path (waiting, candidate, request, MSHR or owed refill) with the matching slot state. The table count and room flags match its valid entries. The snapshot registers of the victim stage are part of the state. A valid snapshot of the tracked set must show every way it leaves open as the harness directory has it now: invalid, or valid with the same tag. Only the way granted in the snapshot cycle and a way drained in that cycle may differ. The granted way is blocked in the snapshot, and the drained way is masked from the choice.

The table helpers rest on two records kept by the harness:

- For each way of the tracked set, the entry that blocked its last allocation or refill, taken from ``commit_index`` and ``refill_index`` of the table.
- The entry that took the tracked line, taken from the victim and recall tags at the table ports, with a valid bit that an acknowledge of that entry clears.

A way held back by the table is pending and blocked by its recorded entry, which is valid and holds the way's line. An entry blocks a way of the tracked set only as the recorded entry of that way, and holds the tracked line exactly when it is the recorded entry of the line. While the line is in the table, every way that has it is draining, owed a refill or held back by the table, and the line is neither the candidate, nor in the request register, nor open. With the records, no helper needs a rule over every pair of entries that can block one way, whose run time grows fastest with the number of entries.

A first group of helpers states that the choices of the units land on a requester: the round-robin pick of the MSHR file takes an eligible slot, the victim way is free in the snapshot, the table allocates only free entries, the MSHR file names a free MSHR when it finds one, and a blocked allocation or refill names a matching entry. These hold in every state, whatever the registers contain. No later run assumes them, because none needs them and assuming them slows the later runs.

The proof is split into seven steps, so that no induction run has to prove every helper at once. The steps run from the same harness and are chosen by its ``STEP`` parameter. Each step asserts one group and assumes only groups of earlier steps (all of them except the choice helpers), so no step rests on what it proves. A later group is left out of the earlier steps, not assumed.

The table-wait and table-entry steps are split again to keep every run well inside the time limit. Each of their runs asserts one helper, or one slice of its ways or entries (``GROUP``, ``PART`` and ``PARTS``), and assumes every helper of its own step in the cycle before only. A register holds whether they all held. Together the runs of a step show that the whole step is inductive, and no run assumes a helper of its own step in the cycle that it checks.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Run
     - Asserted
   * - ``fill_choice``
     - the pick, victim way, free entry and free MSHR are requesters, and a blocked allocation or refill names a matching entry
   * - ``fill_bookkeeping``
     - table count and room flags, the request register against its MSHR, the candidate set, and every tag with beats owed has a valid MSHR
   * - ``fill_path``
     - no two ways of the tracked set hold one line, both snapshots agree with the directory on every open way, and every waiting, candidate, MSHR or refill way has the matching slot state and is in no other step
   * - ``fill_wait_way0`` to ``fill_wait_way7``
     - a way held back by the table is pending and blocked by its recorded entry, one way per run
   * - ``fill_wait_line``
     - the recorded entry of a way held back by the table is valid and holds the way's line
   * - ``fill_block_lower``, ``fill_block_upper``
     - an entry blocks a way of the tracked set only as that way's recorded entry (entries 0 to 15, entries 16 to 31)
   * - ``fill_owed``
     - the tracked line is owed exactly while it waits, is the candidate or is in the request register, and an open ReadUnique holds the MSHR of its way
   * - ``fill_table``
     - while the tracked line is in the table, every way that has it is draining, owed a refill or held back, and the line is neither the candidate, nor in the request register, nor open
   * - ``fill_line_entry``
     - an entry holds the tracked line exactly when it is the recorded entry of the line
   * - ``fill_unique``
     - the four properties

The steps run in this order: ``fill_choice``, ``fill_bookkeeping``, ``fill_path``, then the eleven table-wait runs, ``fill_owed``, then ``fill_table`` and ``fill_line_entry``, and last ``fill_unique``.

Results
=======

``make formal`` runs ``dv/formal/run.sh build/formal``. The script runs as many proofs at once as there are cores (``ZAM_FORMAL_JOBS`` overrides this), starting with the longest, stops each after 420 seconds and writes ``build/formal/report.txt``. It fails when a tool is missing, when sby reports anything other than PASS, or when a pass is not a complete k-induction or PDR proof. A time-out or an undecided induction step is a failure.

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
     - k-induction, k = 1, unbounded
     - 3
   * - ``recall_answer``
     - smtbmc yices
     - PASS
     - k-induction, k = 1, unbounded
     - 3
   * - ``watch_wake``
     - smtbmc bitwuzla
     - PASS
     - k-induction, k = 1, unbounded
     - 10
   * - ``tracker_order``
     - smtbmc yices
     - PASS
     - k-induction, k = 1, unbounded
     - 11
   * - ``fill_choice``
     - smtbmc bitwuzla
     - PASS
     - k-induction, k = 1, unbounded
     - 7
   * - ``fill_bookkeeping``
     - smtbmc bitwuzla
     - PASS
     - k-induction, k = 1, unbounded
     - 12
   * - ``fill_path``
     - smtbmc bitwuzla
     - PASS
     - k-induction, k = 1, unbounded
     - 26
   * - ``fill_wait_way0``
     - smtbmc bitwuzla
     - PASS
     - k-induction, k = 1, unbounded
     - 18
   * - ``fill_wait_way1``
     - smtbmc bitwuzla
     - PASS
     - k-induction, k = 1, unbounded
     - 16
   * - ``fill_wait_way2``
     - smtbmc bitwuzla
     - PASS
     - k-induction, k = 1, unbounded
     - 21
   * - ``fill_wait_way3``
     - smtbmc bitwuzla
     - PASS
     - k-induction, k = 1, unbounded
     - 21
   * - ``fill_wait_way4``
     - smtbmc bitwuzla
     - PASS
     - k-induction, k = 1, unbounded
     - 17
   * - ``fill_wait_way5``
     - smtbmc bitwuzla
     - PASS
     - k-induction, k = 1, unbounded
     - 17
   * - ``fill_wait_way6``
     - smtbmc bitwuzla
     - PASS
     - k-induction, k = 1, unbounded
     - 18
   * - ``fill_wait_way7``
     - smtbmc bitwuzla
     - PASS
     - k-induction, k = 1, unbounded
     - 19
   * - ``fill_wait_line``
     - smtbmc bitwuzla
     - PASS
     - k-induction, k = 1, unbounded
     - 31
   * - ``fill_block_lower``
     - smtbmc bitwuzla
     - PASS
     - k-induction, k = 1, unbounded
     - 24
   * - ``fill_block_upper``
     - smtbmc bitwuzla
     - PASS
     - k-induction, k = 1, unbounded
     - 23
   * - ``fill_owed``
     - smtbmc bitwuzla
     - PASS
     - k-induction, k = 1, unbounded
     - 20
   * - ``fill_table``
     - smtbmc bitwuzla
     - PASS
     - k-induction, k = 1, unbounded
     - 43
   * - ``fill_line_entry``
     - smtbmc bitwuzla
     - PASS
     - k-induction, k = 1, unbounded
     - 20
   * - ``fill_unique``
     - smtbmc bitwuzla
     - PASS
     - k-induction, k = 1, unbounded
     - 11

The times are from one run of ``make formal`` on two cores with little other load, which took 203 seconds of wall time and 363 seconds of CPU time for all 22 proofs. The helpers of the barrier, recall and watch proofs make their properties 1-inductive, and yices and bitwuzla both prove them at k = 1. Bitwuzla proves the watch proof in half the time that yices takes.

Every fill run passes, so ``dv/formal/known_failures.txt`` lists none of them and the fill property rests on proved helpers only.

The tracker proof does not finish with full traffic. With pushes to any slot and any of the 64 entries, its induction step was undecided after 23 minutes with yices and after 7 minutes with bitwuzla, and ``abc pdr`` had proved none of the outputs after 13 minutes.

We keep two slots and five entries, which leaves the proof well inside the time limit when it shares the machine with the other proofs. A cover run of the same harness (depth 14) reaches a slot with five queued groups that issues, both slots holding two or more groups while one issues, and a push into a slot in the cycle that it issues with one and with three groups queued.

Fault checks
------------

Each of the first four proofs was run once on a copy of its unit with one planted fault, to show that it can fail. The bounded runs start from reset, so each failure below is a real trace.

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

The fill runs are checked the same way by ``dv/formal/planted.sh``, which ``make formal-planted`` runs outside CI. The script copies the fill RTL into the build folder and plants one fault in each copy. These are deliberate test bugs, applied to the copies only, and the RTL in ``rtl`` is never changed. A fault counts as caught only when sby fails and the expected check is among the failed ones. The script also fails when the text to be replaced is no longer found exactly once, so a change to the RTL cannot turn a fault into a silent pass. A bounded run asserts every helper and property of the harness from reset (``CHECK_ALL``), so its failure is a real trace. A proof run is the run of the helper that the fault breaks, and its failure is a counterexample to the induction step. Each run stops after 900 seconds, and the three runs below took 8 minutes in all on the loaded machine.

.. list-table::
   :header-rows: 1
   :widths: 22 40 38

   * - Fault
     - Change in the copy
     - Outcome
   * - ``table_not_blocking``
     - ``commit_blocked_o`` of the table is tied low, so a miss of a line that is still in the table is not held back and its ReadUnique can go out
     - the ``fill_table`` run fails in its induction step on ``h_table`` (40 s)
   * - ``pick_keeps_pending``
     - the MSHR file leaves a picked slot pending, so one miss can be picked and requested a second time
     - ``h_pending`` fails at step 4 of a bounded run (depth 8, 94 s)
   * - ``move_keeps_candidate``
     - the candidate stays valid after it moves to the request register, so it can move again and send a second ReadUnique for one miss
     - ``h_candidate`` and ``h_owed_single`` fail at step 5 of a bounded run (depth 8, 370 s). The ``fill_path`` run on the same copy fails in its induction step on ``h_candidate``.

Concurrent checkers
===================

Each property also has a concurrent SVA version in a checker bound to its unit. The checkers follow every item at once instead of one tracked item, and they allow barrier clears. They are listed in ``rtl/zam_chk.f``, so they run in every top-level test, and in the unit tests of the barrier engine, the recall engine, the watch table, the tracker and the fill engine, all built by Verilator with ``--assert``.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Checker
     - Assertions
   * - ``rtl/chk/zam_barrier_release_chk.sv``
     - ``a_release_owed``, ``a_release_older_first``. A clear drops what is owed except a release already offered, and the barrier may complete the same generation again before that release is taken, so up to two releases of one generation are counted.
   * - ``rtl/chk/zam_recall_answer_chk.sv``
     - ``a_recall_room``, ``a_answer_owed``, ``a_open_held``. The release rule is ``a_release_after_handoff`` in ``rtl/chk/zam_recall_engine_chk.sv``.
   * - ``rtl/chk/zam_watch_wake_chk.sv``
     - ``a_arm_free``, ``a_wake_owed``, ``a_wake_fields``
   * - ``rtl/chk/zam_tracker_order_chk.sv``
     - ``a_push_free``, ``a_issue_head``, ``a_chain_owed``, ``a_chain_single``. The checker covers every slot and entry with a record of each group head (owner slot and rank, the number of groups linked ahead of it), and an issue must take rank zero. It is bound to ``zam_tracker_chain``.
   * - ``rtl/chk/zam_fill_engine_chk.sv``
     - ``a_read_once_per_miss``, ``a_read_not_held``, ``a_read_not_filling``, together with the older ``a_no_read_of_table_line``. The checker follows every line. It keeps the line owed by each victim grant or refill per slot, and the line of every accepted ReadUnique until its last beat is taken, both from the engine ports. It also holds a twin of every helper of the fill proof (below).

Fill proof helpers
------------------

Each helper of the fill engine harness has a concurrent twin in ``zam_fill_engine_chk``, named ``a_`` followed by the label of the helper (``h_pending`` becomes ``a_h_pending``). The twins read the same internal registers of the victim stage, the table and the MSHR file as the harness, through the bind. Where the harness follows the tracked line and its set, the twin follows every line, every set, every slot and every table entry. The four properties of ``fill_unique`` already had their twins, listed first below.

.. list-table::
   :header-rows: 1
   :widths: 34 30 36

   * - Harness check
     - Twin
     - Scope in simulation
   * - ``a_request_owed``, ``a_request_not_held``, ``a_request_not_open``, ``a_request_not_in_table``
     - ``a_read_once_per_miss``, ``a_read_not_held``, ``a_read_not_filling``, ``a_no_read_of_table_line``
     - every ReadUnique. The first twin is stronger, because exactly one way must owe the line.
   * - ``c_pick``, ``c_grant``, ``c_victim_entry``, ``c_recall_entry``, ``c_commit_index``, ``c_refill_index``, ``c_mshr_free``
     - ``a_c_pick`` to ``a_c_mshr_free``
     - the same signals
   * - ``h_count``, ``h_candidate_set``, ``h_request``, ``h_outstanding``, ``h_first_beat``
     - ``a_h_count`` to ``a_h_first_beat``
     - the same signals, with the open ReadUnique and first beat of each MSHR recorded at the line port
   * - ``h_set_unique``, ``h_snapshot``, ``h_pending``, ``h_candidate``, ``h_mshr``, ``h_refill``
     - ``a_h_set_unique`` to ``a_h_refill``
     - every set, both snapshots whatever their set, every slot
   * - ``h_wait``, ``h_wait_line``, ``h_block``
     - ``a_h_wait``, ``a_h_wait_line``, ``a_h_block``
     - every slot and entry, with the blocking entry recorded per slot
   * - ``h_owed``, ``h_owed_single``, ``h_open``
     - ``a_h_owed``, ``a_h_owed_single``, ``a_h_open``
     - every line that is pending in a way, is the candidate, is in the request register, is owed or has an open ReadUnique
   * - ``h_table``, ``h_table_line``, ``h_line_entry``
     - ``a_h_table``, ``a_h_table_line``, ``a_h_line_entry``
     - every table entry, with the line placed in each entry recorded from the victim, recall and acknowledge handshakes

The harness keeps its own directory of the tracked set. The twins read the directory that the engine sees instead, which is the line buffer directory at the top level and the bench model in the unit test. The drain and release events do not reach the engine, and the unit bench does not drive them, so the twins take a drain from a slot that was valid in the previous cycle and is draining now, and a release with refill from a slot that was draining and now needs a fill. A slot released with refill owes a refill request until the engine takes one for it. In the owed and open twins, a line is owed while a way of its set keeps it in the per-slot record of ``a_read_once_per_miss``, and a ReadUnique is open while its MSHR keeps it in the record of ``a_read_not_filling``.

The helpers are written as functions of the values sampled at the clock edge, so they run once per cycle and not on every change of the directory.

The fill engine unit test passes with every twin on, on its three seeds (12,642,840 checks, none failed), and so do the top-level tests of ``dv/run_tests.sh``, which bind the same checker. We planted four faults in copies of the RTL in a build folder, never in ``rtl``, and ran the fill engine unit test on each copy. Every seed stopped on the expected twin before any other check failed.

.. list-table::
   :header-rows: 1
   :widths: 22 40 38

   * - Fault
     - Change in the copy
     - First failure, seeds 1, 2 and 3
   * - ``pick_keeps_pending``
     - the MSHR file leaves a picked slot pending
     - ``a_h_pending`` in cycle 8, 8 and 8
   * - ``move_keeps_candidate``
     - the candidate stays valid after it moves to the request register
     - ``a_h_candidate`` in cycle 10, 428 and 10
   * - ``table_not_blocking``
     - ``commit_blocked_o`` of the table is tied low
     - ``a_h_table`` in cycle 8,088, 8,092 and 8,101
   * - ``count_drops_recall``
     - the table count leaves out an accepted recall write-back
     - ``a_h_count`` in cycle 100, 75 and 123

The first three are the faults of ``dv/formal/planted.sh``. The proof catches ``table_not_blocking`` in its induction step only, and the unit test reaches it from reset.

Open items
==========

- At most one release, answer or wake is proved, together with the invariants that keep the owed item alive. That the item is eventually delivered is a liveness property and is not proved. The latency tests of the barrier engine and the recall engine cover it in simulation.
- The tracker proof covers two fixed slots and five entries. With free traffic over all slots and entries its induction step was undecided after 23 minutes with yices and 7 minutes with bitwuzla (Results), so the full size rests on the concurrent checker in simulation.
- The tracker proof starts at the push into a chain and ends at the issue. The append stage (A1 to A3, where each accepted op becomes one link), the member lists of merged groups and the pass stage up to the retire are outside it. The tracker checker covers them in simulation (``a_append_on_link``, ``a_append_free_entry``, ``a_pass_members_live``).
- Issue order is stated per slot. It gives the order per line only while every op of the line links into the slot that holds the line. That rests on the directory lookup of the append stage and is checked in simulation only (``a_link_hit_slot``, ``a_one_line_one_slot``).
- The fill harness has no cover run, so ``make formal`` does not show that its look-ahead constraints leave a victim grant of the tracked line reachable.
- The planted table fault is caught by a counterexample to the induction step only. A trace from reset needs the line filled, drained and written back first, about 15 cycles, and a bounded run that deep was not tried. The twin ``a_h_table`` catches it in the fill engine unit test.
- The fill engine proof models the directory of the tracked set in its harness and drives the fill staging, recall and tracker look-ahead events from free inputs under their rules. That those units keep the rules is checked in simulation only, where ``a_grant_not_busy`` and ``a_victim_address`` also check every grant against the ways as they are in the grant cycle.
