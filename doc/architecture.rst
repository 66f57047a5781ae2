============
Architecture
============

The unit executes far atomics at the home node of one mesh slice. Every accepted request holds one of 64 tracker entries until its response has been sent. Requests to one 64-byte line are linked into a chain in arrival order, and the head group of each chain issues into a read-modify-write pipeline over a 128-line buffer that owns its lines exclusively. Lines come from the LLC slice through 32 MSHRs and leave on eviction or recall. Barrier arrivals use their own counter pipeline. Wakes and barrier releases leave on the event channel.

There is one clock, 450 MHz at the ASAP7 slow corner (2.22 ns), and one synchronous active-low reset. Units talk through SystemVerilog interfaces with modports, and the top level has flat ports.

Units
=====

.. list-table::
   :header-rows: 1

   * - Unit
     - Job
     - Storage
   * - ``zam_ingress``
     - decode, legality and alignment, free-entry allocation and credits behind a registered ready, dispatch to chain, barrier or error
     - flops
   * - ``zam_tracker``
     - chains of groups per slot, append stage, issue arbiter, passes in flight per slot, first-pass-owed bits, copies of the line-valid state and the recall block
     - control in flops, entry RAM 64 x 187
   * - ``zam_combiner``
     - open-group table of 8, merge decision at link time, pipelined folds, member prefixes, return values at response time
     - group RAM 64 x 128, prefix RAM 64 x 128
   * - ``zam_line_buffer``
     - directory, eight SECDED word banks, RMW pipeline with forwarding, bank-port sharing for fills and readouts
     - directory in flops, banks 8 x 128 x 72 in macros
   * - ``zam_int_alu``
     - one combined integer operation on a 64-bit word, or a 128-bit compare
     - none
   * - ``zam_fp_alu``
     - FADD, FMIN and FMAX on four formats, three stages
     - flops
   * - ``zam_fill_engine``
     - MSHRs, victim choice, fill staging, pending-write-back table, write-back staging and lanes, poisoned-fill reports
     - flops
   * - ``zam_recall_engine``
     - recall entries, block, drain, readout, write-back, response and reacquire
     - one line of staging per entry
   * - ``zam_barrier``
     - 256 barriers with generations and two pending releases each
     - RAM 128 x 64, flops
   * - ``zam_watch_table``
     - 128 wait-on-address entries and the wake drain
     - RAM 128 x 64, flops
   * - ``zam_response``
     - completion queue, result store, member walk, response formatting, event arbiter
     - result RAM 64 x 159
   * - ``zam_csr``
     - APB4 slave, control, error log, interrupt, counters, ECC injection
     - flops

RAMs
----

Every RAM sits behind the 1R1W wrapper ``zam_rf_1r1w``, which tiles the ASAP7 ``fakeregfile_128x64`` and ``fakeregfile_64x64`` macros in 64-bit columns. The macros have a registered read and a per-bit write mask. A read and a write of the same row in one cycle return the old data, so every user bypasses. Simulation uses behavioural models of the two macros in ``dv/models``. Arrays of at most 4,096 bits that need several reads or a match per cycle stay in flops.

Clock and reset
---------------

``rst_ni`` is synchronous to ``clk_i``, so a plain flop registers it and no synchronizer is needed. The units run on 22 registered copies of it. ``zam_top`` holds nine, one for each of its eight units outside the two containers and one for the port gating. The line buffer takes five and the fill engine eight, one for their own logic and one for each sub-unit with a reset. Each copy drives the flops of one unit only, so the placer can put it next to its loads and no reset net has to cross the die.

- Each top-level unit takes one copy.
- The line buffer and the fill engine are not layout units. They take a vector of copies on ``rst_ni``, one for each sub-unit with a reset and one for their own logic, indexed by the ``ZAM_LB_RESET_*`` and ``ZAM_FILL_RESET_*`` names in ``zam_pkg``. The bank array has no reset and takes none, and the integer and FP ALUs sit inside the RMW pipeline and share its copy.
- The port gating (``ports_open``, ``inputs_open`` and the APB replay flop) takes a copy of its own.

The ready and valid outputs, ``irq_o`` and the APB select are gated with ``rst_ni`` and the port copy (``ports_open``), which keeps every port closed from the cycle in which ``rst_ni`` falls. The ready and valid inputs that go into the units are gated with the port copy alone (``inputs_open``), because the net of ``rst_ni`` reaches every port across the die and would start the input paths. In the first cycle of a reset the units can therefore take a transfer that the outside never sees, because the matching output is already low. The units enter reset in the next cycle and discard it with all other state, as they discard work already in flight.

Every copy loads ``rst_ni`` directly, so all of them rise in the same cycle, one cycle after ``rst_ni``. The bound checkers of the two containers see the AND of their copies.

Every bound checker is disabled by the reset of the unit it watches. The APB select falls with ``rst_ni``, a cycle before the register block's copy, so a setup phase can lose its access phase inside the block. The host protocol is therefore checked on the ports against ``rst_ni`` by the top-level checker, and the register block's checker keeps only the rules that hold on the gated select. No other unit input is gated with ``rst_ni``.

Yosys merges identical flops (``opt_merge``), which would fold the copies back into one. ``zam_reset_reg`` therefore puts ``(* keep *)`` on the ``always_ff`` of each copy. The attribute has no effect on the variable. Read with the slang frontend, the block keeps all 22 reset flops through ``hierarchy``, ``proc``, ``flatten`` and ``opt -full``.

Main path
=========

Accept
------

Ingress takes one request per cycle while it holds a free entry. The entry comes from a free bitmap with a registered find-first, so ``req_ready_o`` never depends on downstream logic. Its flop is reset high. Like every port output it is gated with ``rst_ni`` and with the reset copy of the port gating, so it rises in the second cycle after ``rst_ni`` rises. A short queue between ingress and the tracker absorbs the cycles in which the append stage holds. Illegal requests go straight to the response unit with their status and never enter a chain.

Append
------

The append stage has three cycles, A1, A2 and A3, and takes one op per cycle.

.. list-table::
   :header-rows: 1

   * - Stage
     - Input
     - Work
   * - A1
     - head of the ingress chain queue
     - directory lookup, corrected by the allocation and release of the same cycle, result registered with the op
   * - A2
     - op, hit and slot from flops
     - victim choice on a miss, allocation
   * - A3
     - op, hit and linked slot from flops
     - merge decision, link, entry RAM write

A1 looks the line up in the directory and registers the op together with the hit and the slot. The directory still shows the state before the allocation and release that happen in the same cycle, so the registered result is corrected for them:

- An allocation of the same line by the op in A2 turns the result into a hit on the allocated slot. Two ops on one line in consecutive cycles therefore end in one slot.
- An allocation of the hit slot for another line turns the result into a miss.
- A release of the hit slot without refill turns the result into a miss. A release with refill leaves the hit, because the slot goes back to need-fill with the same line.

The lookup starts at a register of the directory and not at its port. The head of the chain queue is a register of its own in ingress, after a FIFO of three entries, so the head address of the next cycle is known in the cycle before. It depends on the push and the pop of that cycle. Ingress drives it as ``chain.line_addr_next``, the tracker passes it on as ``dir.lookup_line_addr_next``, and the directory registers it in every cycle:

.. list-table::
   :header-rows: 1

   * - Register
     - Unit
     - Loaded from
   * - ``chain_head_q``
     - ingress
     - the FIFO head, or the push when the FIFO is empty, whenever the head is empty or popped
   * - ``lookup_line_addr_q``
     - directory
     - ``lookup_addr_next_i`` in every cycle

The copy therefore holds the head address whenever the head is valid, and A1 in cycle t looks up the head of cycle t as before. No cycle is added to the append stage, and the queue still holds four requests with one cycle from push to head. The path from the queue through the tracker ends at the copy, and the tag compares run from the copy into the tracker's A1 correction and ``second_hit_q``. The copy needs no reset, because the queue is empty after reset and the first push loads the copy in the cycle before the head becomes valid. The copy and the head register both carry ``(* keep *)``, because they hold the same address and Yosys merges equal flops. The line buffer checker asserts that the copy equals ``chain.req.line_addr`` whenever the head is valid, and the ingress checker asserts that the head address is the one named for it in the cycle before.

A2 works only from its own flops and the registered state of the other units. On a miss it asks the fill engine for a victim way in the line's set. The fill engine picks by pseudo-LRU among ways that are not busy, preferring invalid ways and then unwatched ones, and commits the choice in the same cycle: the new line is installed as need-fill, its ReadUnique is queued, and a valid victim's address enters the pending-write-back table with its readout queued. A way is busy while it has a chain, a pass in flight, a fill, a readout, a recall or a first pass owed. The allocation is written into the directory state at the end of the cycle, so a miss on the same set in the next cycle finds the way blocked in its snapshot (see Victim stage) and picks another.

An op leaves A2 when it has a hit that is not released or when it is granted a way. A3 registers the op, its hit bit and the slot it links to, so the victim choice ends at flops in the tracker and does not reach the chain or the combiner. We split the stage this way because the path from the snapshot through the grant, the link and the merge decision into the chain crossed three units in one cycle.

In A3 the op is linked at the tail of the slot's chain. In the same cycle the combiner decides whether it joins the slot's open tail group (same word, size and class, fewer than four members). Merging is therefore settled at link time. A3 never holds, because the chain, the combiner and the entry RAM take one link in every cycle. The combiner folds the operand into the group's combined value in a pipelined step and marks the group busy until the fold is written, and a busy group does not issue.

An op in A2 holds in two cases, and it is evaluated again in every cycle that it holds:

- No way is free or the table is full. The set-full hold counter counts the cycle, and the next cycle asks again with the state of that cycle.
- Its hit slot is released without refill in this cycle. The release was decided on a chain that did not include the op, so the op does not move to A3. Its hit is cleared at the end of the cycle, and it asks for a victim in the next cycle.

The op in A3 counts as a chain of its slot in the tracker's busy vector (``slot_busy``) until it has linked. A recall that releases the slot in that cycle therefore releases it with a refill, and the op links into a slot that goes back to need-fill. The victim choice skips the slot, and the free mark of a retiring pass is not raised for it. An op that hits in A2 the slot that the op in A3 links to (two ops on one line in consecutive cycles) needs no extra rule. It reaches A3 one cycle later, when the first op is in the chain and its open group is in the combiner.

A recall releases its slot from flops one cycle after the handoff of its write-back (see Recall), so the release correction in A1 and the hold in A2 start at registers. An op that hits the slot in A2 in the handoff cycle is not held, because the release is not visible yet. It reaches A3 in the release cycle, counts in ``slot_busy`` and turns the release into a refill. An op that hits the slot in A2 in the release cycle is held as above when there is no refill.

The chain queue is popped when A2 is empty or moves its op to A3 in that cycle, so back-to-back ops move through at one per cycle and MSHR reuse is not lengthened. A3 adds one cycle to the latency of every op but none to its throughput. A recall accepted while an op sits in A1 or A2 reaches it through victim choice in A2, which masks recalls accepted up to its snapshot cycle (see Victim stage), and through the release rules above. A recall of a line that an op has already hit only blocks issue, and the op stays in the chain like any other.

The victim interface is driven from the A2 flops. In every cycle the tracker also names the two sets that the next request can be in, together with ``advance``, and the fill engine registers the way state of both (see Victim stage). Both sets come from flops. The snapshot registers wait for the grant only to fold the granted way into its blocked bit, through one slot compare per way, which ends at the snapshot flops and not on any path out of the fill engine.

On reset the A2 and A3 valid bits are cleared. The registered op, hit and slot need no reset.

Issue
-----

Each cycle the tracker issues one group from the slots whose head group is ready: line valid, group not busy, no recall block and no FP interlock. A slot with its first pass owed wins. Issue reads the entry RAM and the group RAM and hands the pass to the line buffer. Issue is the only place where an op waits. After an FP pass the slot does not issue again for three cycles, so the next pass can take the FP result from forwarding.

The arbiter request of a slot is an AND of tracker flops only, so no input port of the tracker reaches the arbiter:

.. list-table::
   :header-rows: 1

   * - Term
     - Source
   * - chain valid, head group not busy, FP gap over
     - per-slot ready flop
   * - line valid
     - per-slot copy of the directory state
   * - no recall block, or first pass owed
     - per-slot copy of the recall block, and the owed flop

The directory and the recall engine are laid out as separate units, so a request built from their flops would start at a tracker input with the port delay already spent. We keep the two conditions in the tracker instead, loaded from values of the next cycle:

- The valid copy of a slot follows the events that the directory applies. A release, a drain, a filling report or an allocation of the slot clears it and a ready report sets it, with the directory's priority (release, drain, ready, filling, allocation). Both the copy and the directory state reset to not valid, so from the first reset on the copy equals ``dir.state == ZAM_SLOT_VALID`` in every cycle, which the tracker checker asserts.
- The recall engine drives the block of the next cycle (``recall_block_next_o``) and the tracker registers it. The engine builds it from its entry flops and the lookup result, not through its next-state logic. An entry in BLOCK or READ blocks its slot, an entry in WRITE blocks it up to the cycle of its handoff, and a lookup that misses the pending-write-back table and finds the line held blocks the held slot. A checker bound to ``zam_top`` asserts that the tracker's register equals the slots of the recall entries in BLOCK, READ and WRITE in every cycle.

Neither copy adds a cycle. The tracker sees a slot valid, blocked or unblocked in the same cycle as the directory or the recall engine state shows it.

Issue never looks at the combiner in the same cycle. A group is busy in the two cycles after an op links into it, which are the cycles of the combiner's fold and write. The tracker records the slot of the previous cycle's link and derives busy from it. Links always go to the tail of a chain, so a head group can only be busy while it is the tail or the group just before it. The ready flop of a slot is computed from:

- the chain valid bit and whether the head is the tail, both from flops,
- the link of this cycle and of the previous cycle into the slot,
- the FP gap counter after this cycle,
- the pop of this cycle.

For the slot that issues, the ready flop is set from the next group in its chain, which the chain holds in flops. The next group is ready when it exists, when no link into the slot in this or the previous cycle can have touched it, and when the issued group was not FP. The same slot can therefore issue its next group in the next cycle.

Whether a link joins the tail group or opens a new one is decided in the same cycle as issue. The ready logic does not wait for that decision and treats every link as a change to the tail group. A slot whose tail group is the next to issue can lose one cycle when an op opens a new group behind it. Under a hot word the tail group takes a link in nearly every cycle anyway, so the loss does not show.

The arbiter splits the 128 slots into eight groups of 16. Each group has its own round-robin pointer, and a round-robin pointer over the eight groups picks among groups with a request. Both levels work in the same cycle on the OR of each group's requests. A group pointer moves only when its group wins, so a slot that keeps requesting is served within 128 issues while no first pass is owed. The first-pass-owed filter is applied to the whole request vector before both levels. Both levels are built as one select tree, in which each node ranks its halves by owed request and by position against the pointers, so the winner's slot and head group come out of the tree and the chain reads the head group from it.

The combiner closes the open group of a slot when the issued group is the slot's tail. The close is decided from the slot number and from whether the issued head is also the tail, which the chain flops give directly, not from the group number read out of the chain. The merge decision does not wait for the arbiter. The tracker keeps the A3 slot decoded in flops, and the op opens a new group whenever its slot requests issue with a single group in that cycle (``close_append``). Every issue that closes the group the op would join is covered, because such a slot must request. The rule costs a merge when another slot wins, and when a bubble request or a refill read gates the issue after the pick. The op then opens a new group behind the open one, which only makes the groups smaller. The rule keeps the arbiter off the path through the merge decision into the chain. The request vector reads tracker flops only.

Reset, a bubble request and a refill read gate the issue after the pick, to keep the reset port off the arbiter. Ready flops, the record of the last link and both copies are reset to zero, which matches a directory reset to invalid and a recall engine with every entry free.

Read-modify-write pipeline
--------------------------

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - P0
     - bank read of the word (two banks for 16 bytes), operand lane shift
   * - P1
     - SECDED decode and correction, forwarding selection among the older passes that will be at P4 to P7
   * - P2
     - execute: integer ALU over three old value sources, first FP stage
   * - P3, P4
     - FP stages two and three, integer result delayed
   * - P5
     - write stage for every pass: ECC encode, bank write, result to the response unit, watch arm and wake mark, retire to the tracker
   * - P6
     - forwarding history over the bank read-during-write window

The pipeline never stalls. The write stage is at one depth for every op, so two passes never meet on a bank write port.

The old value at P2 comes from one of three sources: the low or the high word of the P3 result, or a value chosen at P1 from the bank and the older passes (with the FP word of the write stage). The ALU computes the add, the compare and the logic result for each source in parallel and picks the result afterwards, in one AND-OR level whose selects all come from registers. The loop from the P3 result back to itself is therefore one 64-bit add and that select.

At P1 a pass reports the single- and double-bit errors of the bank words it uses, one report per bank, and a double-bit error sets the poison bit of the word's beat. A pass on a line that already has a poisoned beat is answered POISON and reports and poisons nothing, so the error of a line is logged and counted once whether or not its operations were merged. A readout for write-back or recall still reports every error it finds, also in a poisoned beat. The line buffer checker asserts both rules.

Bank ports are shared by priority. The pipeline reads at P0 and writes at P5. Fill words and readout words use the ports it leaves free. A word that has waited 8 cycles makes the line buffer ask for an issue bubble.

Response
--------

The write stage sends the pass result (old value, compare outcome, status and member list) to the response unit. The old value goes into the result store under the group's head entry. The response unit then walks the members, and the combiner's split side forms each member's return value from the old value and the member's stored prefix. One response leaves per cycle. The head member is answered last, because its entry indexes the result store until the group is done. A pass with a double-bit error gives ECC to the head only. The members merged behind it get POISON, because in serial order they come after the head's error has poisoned the beat. Each response frees its entry.

Wake
----

Wakes are marked in the line buffer (``zam_lb_wake``) and sent by the watch table.

- A pass that stores on a watched slot marks a WRITE wake for the slot in its write stage, the stage in which a WAIT arms.
- An eviction or a recall drain marks an EVICT or RECALL wake for the slot. This leave wake waits until no pass of the slot is in flight, because a WAIT among them can still arm after the drain. One waiting slot, the lowest, is chosen a cycle ahead and sent in a cycle without a store wake.

Store wakes take the port first. A leave wake held for 8 cycles (``ZAM_STARVE_LIMIT``) makes the line buffer ask for an issue bubble, and it goes out in the write-stage hole of that bubble. A leave wake that is the only one waiting therefore reaches the watch table within 18 cycles, counted from the first cycle in which it is marked and no pass of its slot is in flight: one cycle for the slot choice, 8 at the limit, one for the bubble request, 7 for the bubble to reach the write stage and one for a tracker that takes the bubble a cycle late. The line buffer unit test holds a leave wake behind 40 store wakes in a row and measured 16 and 17 cycles on its two seeds. The line buffer checker asserts the part from the limit to the wake.

The watch table marks every armed entry of the slot with the reason. It drains the marked entries whose WAIT response has been accepted through a three-row queue to the event channel, where releases take precedence. Entries marked RECALL or EVICT drain first, round-robin among themselves, and store wakes drain round-robin over the 128 entries when no leave wake waits. A watcher that lost its line therefore waits at most for the store wakes already in the queue and its read stage. The top-level test ``wake_behind_store_wakes`` stores to eight lines with 14 watchers each and recalls or evicts a ninth watched line while their wakes drain, with the event channel ready 50 to 100 % of the time. The leave wake left at most 7 cycles after the write-back, with at most 2 store wakes ahead, and the test fails when more than 22 store wakes leave between the line leaving and its first leave wake (one a cycle for the 18 cycles before the mark, the queue and the read stage). The specification sets no bound on wake latency.

An entry stays in use until its wake is accepted at the event port, not when the wake leaves the table. The event arbiter holds one event in its port register (see Event arbiter), and it raises a wake pulse (``perf_o.wakes``, which the counters also use) in the cycle after each wake handshake at the port. The watch table keeps the index of every wake it has handed to the arbiter in a three-row sent queue, and each pulse frees the oldest index in it. This relies on three properties of the arbiter:

- Wakes leave in the order they were handed over, so a pulse always belongs to the oldest wake.
- Releases between them raise no wake pulse.
- At most one wake sits in the port register and one pulse is in flight, so the sent queue holds at most two indices and does not fill.

An entry whose wake is out stays valid, pending, accepted and queued. It is therefore neither allocated to a new WAIT nor marked or drained again. The table can arm it again from the second cycle after the handshake, which is earlier than any WAIT accepted in or after the handshake cycle can reach the write stage. The pulse comes from a flop. ``evt_ready_i`` reaches the pop of the table's output queue through the arbiter's ready, which is one gate deep.

The unit reset clears the table, the sent queue, the port register and the pulse flop together. After reset every entry is free and no pulse is pending, so a stale acceptance cannot free an entry armed after reset. The watch table checker asserts that an entry is freed only by the pulse of its own wake and that every queued entry sits in the read stage, the output queue or the sent queue. The formal proof of the watch table shows, with the port register modelled as a valid bit, that a tracked entry is never armed again before its wake is accepted. The top-level test ``watch_entry_until_wake_accepted`` arms 128 WAITs, wakes them with the event channel stalled and checks that a WAIT is refused until one wake has been accepted.

Barriers
--------

An arrival goes from the ingress decode to a barrier queue and from there to the barrier engine, which takes it in every cycle outside reset. The engine reads the barrier's count and target from a 128-row state RAM (two barriers a row) in that cycle and judges the arrival in the next, its update stage. The generation, has-target and two pending bits of each barrier sit in flops. The update written in the previous cycle is forwarded, because the RAM returns the old row on a read in the cycle of a write. An arrival accepted at the request port in cycle a is judged in cycle a + 3, whatever the response channel does:

.. list-table::
   :header-rows: 1

   * - Cycle
     - Step
   * - a
     - accept at the request port
   * - a + 1
     - capture, decode, push into the barrier queue
   * - a + 2
     - pop by the barrier engine, state RAM read
   * - a + 3
     - update stage: generation, BUSY, target and count checks, response row, pending bit
   * - a + 4
     - release arbiter loads the engine's output register
   * - a + 5
     - offer to the event arbiter, load of its port register
   * - a + 6
     - release offered on ``evt_valid_o``

The response rows wait in an eight-row queue in the engine (``ZAM_BAR_RSP_DEPTH``). A row holds the entry, the status, the completion flag and the 12-bit count. The engine never holds an arrival, so ingress keeps the queue from overflowing. It counts the arrivals it has decoded whose row has not yet left the queue, and the engine returns each row with a registered credit pulse on the barrier interface (``arrive.credit``), one cycle after the response unit pops it. The registered ready of ingress also requires that this count after the current cycle, plus the request accepted in the current cycle, stays below eight, because that request and the one accepted in the next cycle can both be arrivals. With ``rsp_ready_i`` held low and only barrier arrivals, the unit takes 12 of them before ``req_ready_o`` drops: eight rows in the engine and four in the response unit's output queue. Illegal requests alone stop at 8.

The release arbiter picks a barrier with a pending bit, in two round-robin levels of 16, and loads it with its generation into the engine's output register. When both generations are pending, the older goes first. A handed-over release stays in a two-slot in-flight queue until the sent pulse of the event arbiter (``release_sent_o``, one cycle after the port handshake) pops it. One slot is for the release in the port register, the other for the one whose pulse is on the way. An arrival whose barrier and generation match a pending bit or a live slot gets BARRIER_BUSY. For a release handshake on the event port in cycle h, the sent pulse comes in h + 1 and pops the slot at the end of that cycle, so an arrival accepted in cycle a sees BUSY when a <= h - 2 and does not when a >= h - 1.

A BARRIER_CLEAR write reaches the engine as a one-cycle control pulse in the cycle after the APB access phase, cycle k. In cycle k the engine judges the arrival in its update stage first and then clears the barrier's generation, target and pending bits. It also masks the barrier from the release arbiter, withdraws the offer of its output register if that register holds the barrier, and drops the register at the end of the cycle. A release of the barrier handed over at the end of cycle k - 1 or earlier is in the port register or has left, so it is offered on ``evt_valid_o`` by cycle k and still completes. Every other release of the barrier is dropped. An in-flight slot of the cleared barrier is marked not live, so it no longer makes arrivals BUSY, but its sent pulse still pops it in order. The release offer is the only channel in the unit whose valid can fall without a handshake, and it does so only in the cycle of a clear of its barrier.

The barrier checker asserts that the engine is always ready, that every arrival reaches the update stage in the next cycle, that every row push finds room, that a credit pulse follows every pop, and that no offer is made for a barrier cleared in that cycle. The release checker asserts that every release handed to the event arbiter is owed by a completion that no clear has dropped. The ingress checker asserts that the barrier queue holds at most one arrival and that the outstanding count stays within the eight rows. The formal proof of the barrier engine shows the same release rules for one tracked barrier, including clears, and that every hand-over finds an in-flight slot.

Event arbiter
-------------

Releases and wakes share the event port through one port register in the response unit (``zam_response_evt``). The register loads when it is empty or its event is taken in this cycle, and the ready given to the sources is that load condition. Releases take precedence over wakes, except that a wake already in the register leaves first. An event that is not offered on the port therefore waits in its source, a release in the barrier engine's pending bits or output register and a wake in the watch table's output queue, where a clear can still drop a release. The release and wake pulses come from flops one cycle after the port handshake.

``evt_ready_i`` reaches the sources combinationally. Through the port gating and one AND-OR gate it drives the load of the barrier engine's output register, the advance of its round-robin pointers, the clear of the taken pending bit and the in-flight push, and the pop of the watch table's output queue. These paths cross from the response unit into the barrier engine and the watch table. Every other input of them is a flop in its own unit (the source valids, the port register valid and the clear pulse from the CSR block). The clear decode reaches the offer through one 8-bit compare with the output register and the arbiter through the existing 256-bit mask, and adds no priority chain.

Combining
=========

.. list-table::
   :header-rows: 1

   * - Class
     - Combined operation on old value x
     - Member k returns
   * - ADD
     - x + sum of operands
     - x + sum of earlier operands
   * - CLR, SET, EOR
     - (x AND M) XOR B
     - the same form over earlier members
   * - SMAX, SMIN, UMAX, UMIN (one kind)
     - extreme of x and every operand
     - the same over earlier operands
   * - SWAP
     - last swap value
     - x for the first member, else the previous member's value
   * - compare, equal compare values
     - if x equals c then T else x, with T folding the swaps in order
     - x for the first member, else T after the previous member if x equaled c, else x

CLR v is M = NOT v, B = 0. SET v is M = NOT v, B = v. EOR v is M = all ones, B = v. Composing (M1, B1) and then (M2, B2) gives (M1 AND M2, (B1 AND M2) XOR B2).

Residency
=========

Slot states are invalid, need-fill, filling, valid and draining. An MSHR is freed in the cycle the last fill beat is accepted, because the beat then holds a buffer in fill staging, and a freed MSHR sends the next waiting ReadUnique in the following cycle. The slot becomes valid when all eight words are in the banks. Fill words for a slot wait until its victim readout is complete.

The fill lanes end at registers, so the 256 data bits of a lane reach one register and not the 16 beat buffers. Fill staging picks a free buffer and writes its slot, beat index and waiting words in the cycle the beat is accepted (t). The beat data goes into a register per lane in t and is written into the picked buffer at the end of t + 1, under the registered pick. Each bank offers a word from a register loaded from the buffer state, so a word is offered in t + 2 at the earliest, after its data is written. The fill engine checker asserts that no buffer is offered while its data write is due, and that every offered word equals the word of its beat as the lane delivered it. Allocation, the room flag behind the lane ready and the order of the offers are those of the accept cycle, so neither MSHR reuse nor the fill rate changes.

The unit holds a line from the acceptance of its last fill beat until the acknowledge of its write-back. The pending-write-back table keeps the address of every line from victim choice or recall readout until its acknowledge. No ReadUnique goes out for a line in the table, nor for a line with a recall between acceptance and response. Write-back staging copies a victim's address from the table when it takes the readout, and the bank reads of that readout carry it for the ECC error log.

In the cycle between a recall's write-back handoff and its release (see Recall), the line is already in the pending-write-back table and in write-back staging, while the slot still shows draining. Nothing issues on the slot, because its valid copy was cleared at the drain, and victim choice still skips it.

Each MSHR keeps the slot and the tag of the line it fills, so the line address of a last beat comes from the MSHR file and not from the directory. The lane poison bits are registered at the input of the MSHR file, and beat 0's bit is written into its MSHR one cycle after the beat. The held report gives its valid bit, slot and line address in the cycle of the last beat (t) and its two poison bits in t + 1, the last beat's bit from the input register and beat 0's from the MSHR. Beat 0 comes in t - 1 at the latest, so its bit is in the MSHR by the end of t. A reused tag takes its next beat 0 in t + 2 at the earliest, because the next ReadUnique goes out in t + 1, so no new bit overwrites the old one before it is read.

The slot of a last beat is read from the MSHR file by the lane tag, late in the cycle, so the directory registers the held valid bit and slot before it decodes the slot. It takes the poison bits as they arrive and writes them at the end of t + 1. Nothing reads them earlier, because the slot is filling and not offered to victim choice until it is valid, and fill staging reports it ready three cycles after the last beat at the earliest. The line buffer checker asserts that no slot is reported ready in the cycle of its last beat or the next one.

A fill with a poisoned beat is logged once, with the first word of its first poisoned beat, two cycles after its last beat at the earliest. ``zam_fill_poison`` registers the valid bit and line address of each held report to meet its poison bits. Both fill lanes can deliver a last beat in one cycle while the error log takes one error per cycle, so ``zam_fill_poison`` queues the reports in arrival order, lane 0 ahead of lane 1. The queue is two FIFO banks that are written and read in turn, which lets two reports enter in one cycle. A fill takes two beats on one lane and at most 32 are outstanding, so last beats outrun one per cycle by at most 16, and at most 16 reports wait at the end of a cycle. Each bank holds nine, one more than half of that bound, because with 15 waiting the bank being read holds eight and can take the second of two new reports in the cycle it is popped, and the FIFO refuses a push while full even when it is popped. The fill engine checker asserts the bound of 16, and the checker of ``zam_fill_poison`` asserts that no report meets a full bank and that every poisoned fill is logged once, in order.

Victim stage
------------

Victim choice is split over the two append cycles, and the choice cycle reads no way state from the directory. In every cycle the tracker names two candidate sets and marks the slots that change:

.. list-table::
   :header-rows: 1

   * - Signal
     - Source
     - Meaning for the next cycle
   * - ``look_hold_valid``, ``look_hold_set``
     - op register of A2
     - set asked for if A2 holds
   * - ``look_next_valid``, ``look_next_set``
     - head of the ingress chain queue, the op in A1
     - set asked for if A2 advances
   * - ``advance``
     - A2 is empty or moves its op to A3 in this cycle
     - picks one of the two sets
   * - ``append_valid``, ``append_slot``
     - A2 flops, op with a hit
     - the slot has a chain
   * - ``free_valid``, ``free_slot``
     - retire at the write stage
     - the slot is idle

In that cycle, the snapshot cycle, the fill engine registers the eight ways of both sets and ``advance``. Per way it keeps the invalid bit, one blocked bit (need-fill, filling or draining, busy in the tracker, appended, recalled or granted), the watched bit, the tag and the two beat poison bits, and per set the pLRU bits.

In the next cycle, the choice cycle, the preference classes and the masked pLRU walk run on both snapshots side by side. Each class is walked on its own and the class flags pick the way. The walk picks an invalid way exactly when the class of invalid ways has a candidate, so the grant and the victim's valid bit come from the class flags and do not wait for the walk. Each snapshot gives a finished result: the slot, the victim's valid bit, address and poison, whether a way was found, and whether its set is the set of the request. The registered ``advance`` then picks the result of the op now in A2. It drives only this last select in front of the grant, slot and victim outputs.

The snapshot shows the state at the start of the snapshot cycle. The events of that cycle that change a way are applied as corrections:

- A grant in the snapshot cycle. The granted slot is compared with the ways of both sets as they are registered, and the way is registered as blocked. Two misses on one set in consecutive cycles therefore never take one way. The compare sits behind the grant in the snapshot cycle and not in front of the next choice, so it is off the path from the snapshot to the grant and the outputs.
- A hit in A2 in the snapshot cycle, which moves its op to A3 at the end of that cycle. The fill engine ORs ``append_slot`` into the busy bit as it registers it. From the next cycle the op in A3 is in ``slot_busy`` until it has linked. A hit that does not move on because its slot is released keeps the way masked for one cycle, which is harmless.
- The last pass of a slot retiring in the snapshot cycle. The tracker raises ``free_valid`` when the retiring slot has an empty chain, no op in A3, no first pass owed and no younger pass at P0 to P4. Every pass retires exactly five cycles after P0, so the tracker keeps the slots of the passes at P1 to P4 in a short shift register. The latency cannot vary, because the pipeline registers have no enable and are cleared only by the reset that also clears the tracker. The pass has priority on the bank ports and the write stage hands over its result, watch arm and wake mark without a handshake, so a retire is never delayed by bank traffic, back-pressure on the response or event channel, a poisoned word or a recall. The fill engine clears the busy bit of that slot as it registers it. When ``append_slot`` names the same slot in the same cycle, the append wins and the way is registered as busy. The op then links into a slot whose last pass has just retired, and clearing the bit would offer the way in the choice cycle and evict it under a live chain. The fill engine checker asserts that a way appended in the snapshot cycle is never granted in the choice cycle, and the fill engine unit test raises both marks on one slot with a miss on its set in A1 and every other way busy. The tracker checker asserts that every pass retires five cycles after P0, that the mark agrees with the per-slot count of passes in flight, and that a marked slot is idle in the next cycle unless an op in A2 hits it in the marking cycle.
- A fill that completes in the snapshot cycle (``ready_valid``). The slot is registered as valid and not busy in state, so it is offered as soon as its chain is done.
- Recalls. Every recall entry valid in the snapshot cycle, including one accepted in it, is compared with the tags of both sets, and a way that is not invalid and whose line matches is registered as recalled. An invalid way is never masked by a recall. The mask holds from the cycle after acceptance through the cycle after the way is released without a refill or the entry is freed, whichever comes first.

No other event makes an idle way busy within one cycle. Issue and passes need a chain, a first pass is owed only on a slot that is filling, a drain starts at the earliest two cycles after its recall is accepted, and a refill returns a slot that still has a chain. The watched bit and the pLRU bits are taken as they were in the snapshot cycle, because they only rank the candidates.

A drain release is not applied as a correction. When the recall hands its write-back over in cycle r, it releases the way in r + 1 (``release_valid``). Without a refill, the snapshot of r + 1 still shows the way draining, and the directory shows it invalid from r + 2. The way is therefore first offered in cycle r + 3, while its recall entry still waits for the acknowledge and the response. Counted from the release, this is one cycle later than a way whose last pass retires. A release with a refill returns the way to need-fill and keeps it busy. The fill engine unit test releases a way of a full set while a miss on the set waits in A2, and checks that the way is granted in r + 3 and in no cycle before.

A held op is evaluated again in every cycle. While A2 holds, ``look_hold_set`` names the same set, so each choice runs on a snapshot one cycle old with the same corrections.

A recall accepted in the choice cycle is not masked and comes second. Its lookup runs two cycles later, finds the victim in the pending-write-back table, and answers "written back" after the acknowledge, while the watchers get EVICT. The recall engine does not watch allocations for this reason.

The request always finds a snapshot, because the op in A2 was named in the previous cycle as either the held op or the op in A1. Each snapshot still compares its set with the set of the request, and when the picked snapshot is not valid or the sets differ the fill engine holds the request for one cycle with no grant and takes no live read. In operation this never happens. The tracker checker asserts that every request has a matching snapshot, and the fill engine unit test forces the mismatch from its tracker model to check the hold.

At reset the two snapshot valid bits and the registered ``advance`` are cleared, no grant is folded into the snapshot taken in the last reset cycle because the grant is gated with ``rst_ni``, and the look outputs are gated with ``rst_ni``. The tracker clears A2 and A3 at the same time, so the first request after reset uses a snapshot taken after reset. The snapshot data needs no reset.

The grant, the slot and the victim address and poison therefore depend only on the snapshot flops and ``table_room``, with the registered ``advance`` as the last select. The request port enters only through the set compares and the final AND with ``req_valid``. They settle early in the cycle for the directory allocation, the pending-write-back table and the MSHR queue.

Victim poison
~~~~~~~~~~~~~

The victim's poison bits go to the pending-write-back table from the snapshot, not from the directory. A read of the directory behind the grant would be a 128-way select on the granted slot at the end of the path. A read one cycle later from the registered slot would be wrong, because the allocation in the grant cycle clears the slot's poison for the new line, and the old line's bits are lost in the next cycle.

The snapshot bits equal the directory bits in the grant cycle for every way that can be granted, because poison only changes on ways that are masked:

- A fill's poison bits reach the directory and are written in the cycle after its last beat is accepted (see Residency). The slot is need-fill or filling then, and ``ready_valid`` follows three cycles after the last beat at the earliest, after the words have passed through fill staging.
- A double-bit error found by a pass is written at the end of P1. The pass retires four cycles later, and ``free_valid`` needs no pass of the slot at P0 to P4, so the bits are in the directory before the snapshot cycle of a freed way.
- A release or an allocation clears the bits. A released way is draining and recalled, and an allocated way is blocked in the snapshot as the last grant.

Between the grant and the readout the slot holds the new line. No pass reaches the old data, because the new line's fill words wait for the readout and its passes wait for the fill. A double-bit error found by the readout itself is added by write-back staging. The fill engine checker asserts that the poison of every granted victim equals the directory's poison of that way in the grant cycle.

Recall
------

The protocol model (``make model``) fixed the internal rules that the recall path needs. The recall lookup checks the pending-write-back table first, then the slots, and otherwise answers at once. Victim choice skips the way from the cycle after the recall's acceptance until the recall has drained it and released it without a refill, and the released way is offered again as an invalid way in the cycle given in Victim stage. A choice in the acceptance cycle counts as an eviction ahead of the recall (see Victim stage), and the model orders it the same way. Otherwise the recall drains the line itself, and its watchers are woken with reason RECALL. The slot is released one cycle after the handoff of the write-back, from the flops ``release_valid_q`` and ``release_slot_q``, and the refill is decided in that release cycle from the tracker's busy bit of the slot. The bit covers the ops already linked to the slot and the op in A3, so an op that hits the slot in A2 in the handoff cycle links and makes the release a refill. When the slot is released without a refill, an op that hit the slot and sits in A2 in the release cycle does not move on, loses its hit and takes a new slot in the next cycle (see Append). When the chain is not empty or an op in A3 links to the slot, the slot returns to need-fill and every linked op stays in it. Victims may take at most 28 of the 32 table entries, so every recall entry can place its write-back without waiting. Line ownership model check lists all of them (section Decisions for the specification) with their counterexamples (section Counterexamples and directed tests).

A recall of a held line blocks issue for the slot unless its first pass is owed, waits for the passes in flight to leave the write stage, reads all eight banks in one bubble cycle, writes the line back from its own staging with priority on the write lanes, and answers after the acknowledge. A remaining chain goes back to need-fill and reacquires after the response.

The entry moves on to wait for the acknowledge at the handoff, and the block on the slot ends there, so the registered release delays neither the write-back nor the answer. One handoff is taken per cycle, so a handoff in the release cycle of another loads the flops again. A reset clears ``release_valid_q``. The recall engine checker asserts that every release comes exactly one cycle after a handoff, names the slot of that handoff, and carries a refill equal to the tracker's busy bit of the slot in the release cycle.

Forced write-through
--------------------

A recall can find its slot still filling, with the fill words in staging and possibly the victim readout of the old line still owed. The recall engine must not wait for the fill path, so it forces the slot:

- Each recall entry drives its own ``force_valid`` and ``force_slot`` from the cycle after it finds its slot filling until the slot is valid, so several staged slots are forced at once.
- Fill staging writes the forced slot's words ahead of every other slot. Write-back staging reads the forced slot's victim ahead of every other readout from the cycle after the force, because it registers its slot match to keep the recall compare off the bank read ports.
- While a forced readout word or a forced fill word is waiting, the bank scheduler requests an issue bubble at once instead of after 8 cycles of starvation. Read holes and write holes are requested in the same way as for starvation, so a bubble already on its way is not repeated.

Fill words still wait for the victim readout, so the order within the slot is unchanged. Once the words are written the slot becomes valid, the owed first pass issues, and the recall drains and reads out as for a held line.

Budgets
=======

.. list-table::
   :header-rows: 1

   * - Target
     - What limits it
     - Plan
   * - 450 MHz
     - forwarding loop, a 64-bit add and a 2:1 mux
     - met by construction
   * - hot counter, 0.95 responses per cycle
     - one issue, one pass and one response per cycle
     - 1.0
   * - scattered mix, 0.95 ops per cycle
     - at most two bank reads and writes per cycle, FP interlock on its own line only
     - about 1.0
   * - miss stream, 0.75 ops per cycle
     - MSHR reuse every 41 cycles, 32 / 41 = 0.78
     - 0.76 to 0.78
   * - recall, 48 cycles
     - lookup 2, forced write-through 10, first pass 1, drain 8, bubble and readout 2, ECC 1, lane 2, beats 2
     - about 28
   * - barrier release, 8 cycles
     - ingress 2, update 1, pending 1, output register 1, port register 1
     - 6

The forced write-through of a staged slot takes 10 cycles in the worst case: 1 to register the force, 7 for the first bubble to reach the write stage, 1 to write the last fill word and 1 for the slot to become valid. The victim readout needs the read port only, which a bubble frees after 2 cycles, so it finishes inside the same 10 cycles. A recall of a line that is already valid skips these cycles.
