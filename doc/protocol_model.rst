Line ownership model check
==========================

The unit owns every line in its buffer exclusively, takes lines from the LLC
with ReadUnique, gives them back by write-back, and answers the home node's
recalls. We model-check this protocol with two Murphi models, checked by
rumur:

- ``dv/protocol/zam_line_protocol.m``, the message model: the unit, the home
  node with the LLC, and two caching agents, exchanging messages.
- ``dv/protocol/zam_pipeline.m``, the pipeline model: one set of the line
  buffer, cycle by cycle, with the tracker chains, the RMW pipeline, the fill
  and write-back engine and the recall engine, against a home node and LLC
  that act in any cycle.

``dv/protocol/run.sh [build-dir]`` generates, compiles and runs both models,
then runs every design switch turned off and checks that it fails as recorded
below. It is called by ``make model`` and is not part of CI.

Message model
-------------

Each valid/ready channel holds one message, and a handshake that changes state
on both sides is one rule. The messages are ReadUnique, the first and the last
fill beat, write-back and its acknowledge, recall and recall response (not
present, written back), and the caching agents' requests, grants, snoops and
snoop responses through the home node.

- The unit keeps, per line, a slot (invalid, need-fill, waiting for the first
  beat, waiting for the last beat, valid), the chain as a count of waiting
  ops, the first-pass-owed bit, the pending-write-back table and the recall
  entries. An op issues and completes in one step.
- A held line with an empty chain may be evicted at any time, which stands
  for victim choice on a miss to another line of the set.
- The home node keeps a directory per line (free, unit, granted to an agent,
  held by an agent), serves the unit's ReadUnique and the agents' requests in
  any order, snoops an agent that holds the line, recalls a line the unit
  holds for a waiting agent or of its own accord, and accepts every
  write-back and recall response without waiting.
- A caching agent writes the line once when its grant arrives.

Every message that arrives in a state that does not expect it is an error.

The recall readout hands the line to write-back and releases the slot in one
step. The RTL releases the slot one cycle after the handoff, but the home
node sees nothing between the two, because the acknowledge follows the last
write-back beat. The pipeline model checks that cycle.

.. list-table:: Message model sizes
   :header-rows: 1

   * - Parameter
     - Value
   * - line addresses
     - 2
   * - ops arriving at the unit, on any line
     - 4
   * - acquisitions by each caching agent
     - 1
   * - recalls sent by the home node of its own accord
     - 2, plus one per agent request that finds the unit holding the line
   * - recall entries
     - 2
   * - read MSHRs
     - 2
   * - pending-write-back entries
     - 2

Pipeline model
--------------

One rule is one clock cycle. Before a cycle the environment may choose one
home-side event (a recall, accepting a recall response, or a write by another
agent to a line the unit has given up) and may take the bank ports a victim
readout or a fill write would use. The cycle itself takes one line-port event
or request (last fill beat, write-back reaching the LLC, acknowledge, op
arrival). Victim choice and the issue arbiter are free choices among the legal
ones, so the model covers every pLRU and arbiter policy.

- Append stage, A2: lookup, victim choice among ways that are not busy, the
  victim's address into the table at once, and a hold of the op when no way
  is free or the table has no entry for a victim. A held op stops arrivals.
  An op that hits a slot in the cycle the recall releases it without a
  refill is held too, so it looks the line up again in the next cycle. A
  recall accepted in the cycle of a victim choice is looked up after that
  choice, as the RTL lookup two cycles later would be.
- Append stage, A3: an op with a hit or a granted way moves from A2 to A3 and
  links into its slot's chain at the end of the next cycle. A3 never holds.
  Until it has linked, the op counts as a chain of its slot, so victim choice
  skips the slot and a recall release in that cycle refills it.
- Issue: one group per cycle from the ready slots. A slot whose first pass
  is owed wins. A recall blocks the slot unless its first pass is owed.
- RMW pipeline: bank read, execute and write stages, a per-slot count of
  passes from issue to the write stage, and forwarding from the write stage.
- Fill and write-back engine: two MSHRs, the last beat into fill staging
  (which sets the owed bit), fill writes that wait for the victim readout and
  a free bank write port, and victim readouts that wait for a free bank read
  port and a zero pass count.
- Recall engine: lookup (table, held slot, otherwise not present), drain to a
  zero pass count, issue bubbles while the slot's fill words or victim
  readout are outstanding, a readout bubble, the write-back handoff in the
  readout cycle, response after the acknowledge. The slot is released in the
  cycle after the handoff. Until then it keeps its line, issues nothing and
  is busy for victim choice. The release returns the slot to need-fill when
  the tracker's busy state of that cycle (chain, passes in flight, first pass
  owed, op in A3) shows it in use, and frees it otherwise.
- Home node and LLC: recall only of a line whose fill has completed, fills and
  acknowledges in any later cycle, "written back" taken as the release of the
  line.

.. list-table:: Pipeline model sizes
   :header-rows: 1

   * - Parameter
     - Value
   * - sets, ways
     - 1, 2
   * - line addresses
     - 3
   * - ops arriving at the unit
     - 4
   * - recalls sent by the home node
     - 2
   * - writes by another agent
     - 1
   * - recall entries
     - 1
   * - read MSHRs
     - 2
   * - pending-write-back entries
     - 2 (one for victims, one kept for the recall entry)
   * - pipeline stages from issue to write
     - 3
   * - words per line, banks
     - 1, 1

Properties
----------

Both models check the following properties, except where noted.

- Ownership: a line is writable by at most one agent, and the home node
  records the unit as holder whenever the unit holds the line (from the last
  fill beat until its write-back reaches the LLC). Another agent never writes
  a line the unit holds.
- Data: every line carries a value that each op increments. Every op and
  every agent write must read exactly the count of updates applied to the line
  so far, every held copy must equal it, and when everything is quiet the
  current copy equals it. The pipeline model also checks each write-back as it
  leaves. A lost or doubled update, or words of another line, fail the check.
- Order: in the pipeline model every pass carries its per-line arrival
  number, and execute checks that passes of a line run in that order. In the
  message model the chain is a count, so order holds by construction.
- Chains (pipeline model): a line with linked ops that have not issued
  always has a slot, and the slot named by the op in A3 still holds its line,
  so no op is left in a chain that nothing issues.
- Deadlock: in the message model, every reachable state that is not quiet has
  a move, and from every reachable state all ops can complete (a rumur
  liveness property). In the pipeline model, idle cycles repeat the state, so
  a deadlock is a state in which every cycle repeats the state, whatever the
  environment does. The environment has a bounded number of events, so a run
  that cannot finish ends in such a state.
- Progress: every acquisition completes at least one pass before its
  write-back. This is asserted at the recall readout and at victim choice.
- Recall order (pipeline model): a draining recall always finds its own line
  in its way and no write-back of that line pending, and a recall that waits
  for an acknowledge always has a write-back of its line still to come. A
  victim choice in the acceptance cycle of a recall therefore has to count
  as an eviction ahead of the recall.

Covers check that the models reach the cases they are there for: a recall in
the cycle after the last fill beat, a recall of a staged fill, a recall with
passes in flight, a recall that crosses a write-back, a recall that hits the
table before the victim readout, a recall while the unit's ReadUnique waits on
``lrq`` or is filling, a second recall against one waiting chain, an op in
A2 or in A3 that hits a slot in its handoff cycle, an op in A3 that alone
refills its slot at the release, an op in A2 that hits a slot in its release
cycle (once with a refill and once without), an acknowledge in the cycle of
recall acceptance, a victim choice of the recalled way in the cycle of
recall acceptance, and an op held in A2. A cover that is not hit fails the
run.

Results
-------

Measured by ``make model`` (``dv/protocol/run.sh``) with rumur 2025.02.02,
run under ``taskset -c 0,1``. The checker starts eight threads, which then
share two cores of a machine that other jobs kept loaded (load average
between 12 and 16), so the times are above those of an idle machine. The
pipeline model also took 162 s confined to one core, which is within the
script's limit of 300 s but leaves little margin on a loaded machine.

.. list-table::
   :header-rows: 1

   * - Model
     - States
     - Rules fired
     - Time
     - Result
   * - message
     - 672,029
     - 2,805,223
     - 19 s
     - no error, all covers hit
   * - pipeline
     - 3,849,918
     - 10,449,066
     - 86 s
     - no error, all covers hit

The whole script, with the thirteen switch runs, took 3 min 40 s, and every
switch run failed with its recorded error within 3 s.

The two rules for the op in A3 have no switch, so ``make model`` does not show
that the model fails without them. The op counts in the refill decision, or
the recall release would free the slot that the op links to in that cycle.
It counts in the busy ways, or a miss in A2 would take its slot as the
victim. Either case breaks the chain invariant (``a linked op has a slot``).

What the models leave out
-------------------------

- Combining, the FP interlock and the FP stages. A group is one op, and the
  pipeline is three stages deep.
- Eight banks and eight words per line. The pipeline model has one word and
  one bank, and lets other traffic take the ports in any cycle instead. The
  starvation bubble after 8 cycles is left out, so latency is not checked.
- The two fill lanes, the two write-back lanes and their beats. The message
  model has two fill beats on one channel and one write-back message. The
  pipeline model has only the last fill beat and accepts every ReadUnique at
  once.
- Caching agents in the pipeline model, where one agent write between release
  and reacquire stands for them.
- Watchers and wakes, poison and ECC, barriers, resets and the CSRs.
- Latency budgets, such as the 48 cycles of a recall.
- The victim snapshot and A1. The model looks the line up and chooses the
  victim in A2 from the state of the current cycle. A way that a recall
  hands over in cycle r and releases without a refill in r + 1 is offered in
  r + 2, one cycle earlier than in the RTL (Architecture, section Victim
  stage). The free mark of a retiring pass is left out too, because the
  model derives busy ways from the state of the current cycle.
- More than one set, four recall entries and the full table. Other sizes
  were run once by hand and found no error, though some covers are out of
  reach at those sizes: the pipeline model with one way and two lines (five
  ops, three recalls, 308,626 states), and with two recall entries and three
  table entries (4,092,030 states, 186 s on one core), and the message model
  with one line, five ops, four recalls and two acquisitions per agent. The
  run with two recall entries reaches a handoff in the release cycle of
  another slot.

Decisions for the specification
-------------------------------

The models needed the following rules. Each one must be stated in the
interface specification.

1. A "written back" response is sent after the acknowledge of the line's
   write-back. From its handshake the unit holds no copy of the line and has
   no ReadUnique of it outstanding, so the home node may grant the line to
   another agent at once.
2. A "not present" response means the unit held no copy of the line and had
   no write-back of it pending when it accepted the recall. A ReadUnique of
   the line that the home node accepted after sending the recall may still be
   filling, or may have filled, and the home node must treat that fill as a
   new acquisition and recall again after it completes.
3. The LLC accepts and fills a ReadUnique without waiting for any recall
   response, also for a line it is recalling, and acknowledges every
   write-back without waiting on the unit. The home node may hold a
   ReadUnique on ``lrq`` while it takes the line back from a caching agent.
4. The home node has at most one recall of a line outstanding, from sending
   it until the response handshake. It recalls a line only while it records
   the unit as holder, which is from the handshake of the last fill beat
   until a write-back of the line reaches it. The earliest recall is in the
   cycle after the last fill beat.
5. The recall lookup checks the pending-write-back table first (answer
   "written back" after the acknowledge), then the slots (a staged or valid
   slot of the line is drained), and otherwise answers "not present" at once.
   A staged slot is one whose last fill beat has been accepted but whose fill
   words are not all in the banks.
6. No ReadUnique of line L is issued, for any slot, while L is in the
   pending-write-back table or from the cycle after the handshake of a recall
   of L until its response handshake. A ReadUnique issued in the cycle of the
   recall handshake counts as issued before the recall (rule 2).
7. An acknowledge of L in the cycle a recall of L is accepted completes that
   recall: it is answered "written back".
8. Victim choice never takes the way of a recall accepted in an earlier
   cycle, until the response handshake. A choice in the acceptance cycle is
   ordered ahead of the recall: the victim's address is in the
   pending-write-back table when the recall lookup runs, so the recall is
   answered "written back" after the victim's acknowledge and the watchers
   get EVICT.
9. The recall engine hands the write-back over in cycle r and releases the
   slot in r + 1. Until the release the slot keeps its line, issues nothing
   and is busy for victim choice. The release decides on a refill from the
   tracker's busy state of r + 1 (chain, passes in flight, first pass owed,
   op in A3). An op that hits the slot in A2 in r therefore moves to A3, is
   counted in that state and links into the refilled slot. An op that hits
   the slot in A2 in r + 1 moves to A3 only when the slot is refilled.
   Otherwise it stays in A2, loses its hit and looks the line up again in
   the next cycle, where it misses and takes a new slot. A refill decided at
   the handoff would miss the op that moved to A3 in r.
10. The first-pass-owed bit is set when the last fill beat is accepted and
    cleared when the slot's first group issues. The recall readout waits for
    the bit to clear and for the slot's pass count to reach zero. Because the
    first pass needs a valid slot, this also orders the readout after the
    fill writes.
11. While a recall waits on a slot whose fill words are staged or whose
    victim readout is owed, issue stops and other traffic may not take the
    bank ports that victim readout and those fill writes need.
12. When the recall readout is ready and a pass is at the bank-read stage,
    issue leaves out the next cycle, and the readout reads all banks in the
    cycle after.
13. Victims may hold at most the table size less the number of recall
    entries (28 of 32). Every recall entry can then place its readout in the
    table without waiting.
14. An acknowledge moves only recall entries of its line that wait for it to
    "written back". An entry that already has "not present" keeps it, even
    when the unit has meanwhile refilled, evicted and had the line
    acknowledged. The message model found this case. It also passes when
    such an entry changes to "written back", so either rule is safe, but the
    specification must pick one.
15. A way is busy for victim choice while it has a chain, an op in A3, a
    pass in flight, a fill (need-fill, filling or staged), a recall, or an
    owed victim readout. The victim's address enters the table at victim
    choice.
16. Fill words for a slot are written only after its victim readout is
    complete, and no readout or fill write happens on a slot with passes in
    flight.
17. The unit accepts a recall whenever a recall entry is free, whatever the
    state of the line, and never holds ``lrd`` or ``lwa`` ready low for a
    recall.

Counterexamples and directed tests
----------------------------------

Each switch below is a constant in the model, true in the design. With it
false the model fails as listed, and ``run.sh`` checks that it still does.
Each row names the directed top-level test that must cover the case.

.. list-table::
   :header-rows: 1
   :widths: 18 10 24 20 28

   * - Switch
     - Model
     - Failure with the switch false
     - Test
     - Stimulus
   * - ``RECALL_HOLDS_READ``
     - message
     - A reacquire ReadUnique goes out after the write-back acknowledge and
       fills before the delayed "written back" is accepted. The home node
       takes the line as free while the unit holds it again.
     - ``recall_response_stalled``
     - Two ops on L, a caching agent's request recalls L after the fill.
       Hold ``rcs_ready`` low for 20 cycles after the acknowledge. No
       ReadUnique of L on ``lrq`` before the ``rcs`` handshake.
   * - ``RECALL_HOLDS_READ``
     - pipeline
     - Same, with the slot released without a refill and a new op on L that
       takes a new slot after the acknowledge.
     - ``recall_new_slot_waits_response``
     - One op on L, recall in the cycle after the last beat, a new op on L
       after the readout. Hold ``rcs_ready`` low. The new slot's ReadUnique
       follows the ``rcs`` handshake.
   * - ``FIRST_PASS_OWED``
     - both
     - A recall in the cycle after the last fill beat blocks issue at once,
       and the line is written back without an op (livelock under repeated
       recalls).
     - ``recall_after_last_beat``
     - Recall of L in the cycle after its last fill beat, chain of four ops,
       then recall again after every reacquire. Each acquisition completes at
       least one op, and the final image is right.
   * - ``OWED_AT_LAST_BEAT``
     - pipeline
     - The bit is set when the slot becomes valid. A recall while the fill
       words are staged reads the banks before they are written, and the
       write-back carries the way's old contents: the victim's words, or
       none.
     - ``recall_during_fill_staging``
     - The fill of L replaces victim V. Keep the banks busy with ops on other
       lines so that the fill writes wait, and recall L in the cycle after
       the last beat. The write-back of L carries L's data and its first op.
   * - ``PASSES_MAKE_WAY_BUSY``
     - pipeline
     - A miss chooses way W while W's last pass is in flight. The readout
       takes the word before the pass writes it, and the update is lost.
     - ``victim_after_last_pass``
     - Set full, last op on the remaining way, then at once a miss to the
       same set. Check responses and final image.
   * - ``FILL_WAITS_FOR_READOUT``
     - pipeline
     - The fill of the new line is written while the victim readout is held
       off by bank traffic, and the victim's write-back carries the new
       line's words.
     - ``fill_before_readout``
     - Miss that evicts V with a fast fill model while ops on other lines
       keep the bank ports busy. Check V's write-back data and the final
       image.
   * - ``VICTIM_ENTERS_TABLE``
     - pipeline
     - The victim's address enters the table at readout. A recall of V
       before the readout is answered "not present", or a new op on V issues
       a ReadUnique, while V's write-back is still to come.
     - ``recall_of_chosen_victim``
     - Recall of V in the cycle after V is chosen as victim, with the readout
       held off by bank traffic. Then a new op on V. The recall is answered
       after the acknowledge, and V's ReadUnique follows it.
   * - ``RELEASE_CLASH_RETRIES``
     - pipeline
     - An op on L hits L's slot in A2 and moves to A3 in the cycle after the
       handoff, when the recall releases the slot without a refill. The op
       in A3 names a slot that no longer holds L, which the chain invariant
       reports.
     - ``append_in_recall_readout_cycle``
     - Recall of L with an empty chain, and requests on L in every cycle
       around the handoff. A request in A2 in r + 1 takes a new slot, its
       ReadUnique follows the recall response, and it completes after
       reacquire.
   * - ``REFILL_AT_RELEASE``
     - pipeline
     - The refill is decided at the handoff. An op on L hits L's slot in A2
       in the handoff cycle of an empty chain and moves to A3. The release
       in the next cycle frees the slot while the op links to it, which the
       chain invariant reports.
     - ``append_in_recall_readout_cycle``
     - Same recall, a request on L in A2 in the handoff cycle. The request
       completes after reacquire with the reference model's result.
   * - ``ISSUE_WAITS_FOR_RELEASE``
     - pipeline
     - An op on L in A3 in the handoff cycle links, and issues in the next
       cycle while the release returns the slot to need-fill. The pass runs
       on a slot whose data has gone to write-back, which the invariant
       ``no readout or fill write under passes`` reports.
     - ``recall_mid_combine``
     - Recall of L while a chain of adds on one word waits behind the
       drain. The word ends as the fill value plus every operand once, and
       the ops finish after reacquire.
   * - ``CHOICE_BEFORE_RECALL``
     - pipeline
     - A recall of L is accepted in the cycle a held miss chooses L's way as
       victim, keeps the lookup result from the start of the cycle, and
       drains the way that now belongs to the new line.
     - ``recall_meets_victim_choice``
     - Set full with a miss held at the append stage, recall of L presented
       in the cycle L's way becomes free. Check the recall response, both
       write-backs and the final image.
   * - ``ACK_SEES_NEW_RECALL``
     - pipeline
     - A recall of V waits on ``rcq`` while the recall entries are full and
       is accepted in the cycle V's acknowledge arrives. The entry waits for
       an acknowledge that has passed, which the recall order invariant
       reports (or, without it, a deadlock).
     - ``recall_meets_ack``
     - Fill the recall entries with recalls waiting on acknowledges, queue a
       recall of an evicted line V, and time V's acknowledge to the cycle an
       entry frees. The recall is answered "written back".

The ``RECALL_HOLDS_READ`` failure needs a home node that grants the line on
"written back" without looking at fills it served while the recall was out,
which rule 1 allows. A home node that tracks those fills does not need the
rule. We keep the rule in the unit so that the home node does not have to
track them, and rule 1 states what the home node may rely on.

The traces are in the build folder as ``<name>.log``, one per switch run.
