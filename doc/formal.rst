=============
Formal proofs
=============

We prove the ordering and once-only rules of three units with SymbiYosys: the barrier engine, the recall engine and the watch table. Each proof has a harness in ``dv/formal`` that instantiates the unit, drives every input port freely and adds the checks. The units use the ``zam_pkg`` sizes directly, so they are proved at full size (256 barriers, 4 recall entries, 128 watch entries and 128 slots).

Instead of shrinking the unit, each harness follows one item that the solver picks: one barrier, one line address or one watch entry. The item is held in a register with no reset that keeps its first value, which makes it an arbitrary constant. A proof for the chosen item holds for every item.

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

The completion of a barrier is taken from the update stage of the engine (``complete`` and ``update_req_q``), because no port shows it in the cycle it happens. The watch proof identifies the entry of an arm by the RAM write and the entry of a wake by the index in the output queue head. Everything else is matched at the ports.

Environment
-----------

The harnesses constrain the inputs only where the unit relies on a rule of its neighbours:

- Reset is asserted in the first cycle and can be asserted again at any time.
- The tracked barrier is never cleared. A clear drops its owed releases by design, and the bound checker covers clears in simulation.
- The home node recalls a line again only after the previous recall of that line has been answered.
- The entry of an armed WAIT is not armed again before its response is taken.

The directory state, tags, in-flight flags, bank ready and data signals, write-back acknowledges and all ready inputs are free in every cycle.

Induction helpers
-----------------

The proofs use k-induction, which needs the checked properties to be inductive. Each harness therefore also asserts a few invariants that tie its own bookkeeping to the unit state (the pending release flops of the barrier, the entry states and answer register of the recall engine, the entry flops, RAM row, read stage and output queue of the watch table). These helpers are proved along with the properties. They refer to internal names, so a change to those registers needs the helpers updated, while the properties themselves stay at the ports.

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
     - 64
   * - ``recall_answer``
     - smtbmc yices
     - PASS
     - k-induction, k = 3, unbounded
     - 11
   * - ``watch_wake``
     - smtbmc yices
     - PASS
     - k-induction, k = 3, unbounded
     - 98

The whole run took 112 seconds of wall time on a shared, heavily loaded machine. We first tried ``abc pdr`` without the helpers. The barrier proof had not converged after six minutes, so the proofs were moved to k-induction.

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

Concurrent checkers
===================

Each property also has a concurrent SVA version in a checker bound to its unit. The checkers follow every item at once instead of one tracked item, and they allow barrier clears. They are listed in ``rtl/zam_chk.f``, so they run in every top-level test, and in the unit tests of the barrier engine, the recall engine and the watch table, all built by Verilator with ``--assert``.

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

Open items
==========

- At most one release, answer or wake is proved, together with the invariants that keep the owed item alive. That the item is eventually delivered is a liveness property and is not proved. The latency tests of the barrier engine and the recall engine cover it in simulation.
- The tracker proofs (per-line issue in arrival order, and each accepted op issued exactly once from append to pass retire) are not written.
- The fill engine proof (no ReadUnique on ``lrq`` for a line the unit holds or that sits in the pending write-back table) is not written. The held part depends on the directory in the line buffer, so it needs a harness that models the directory, or one that contains both units.
