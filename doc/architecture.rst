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
     - chains of groups per slot, append stage, issue arbiter, passes in flight per slot, first-pass-owed bits
     - control in flops, operand RAM 64 x 256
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
     - MSHRs, victim choice, fill staging, pending-write-back table, write-back staging and lanes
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
     - result RAM 64 x 129
   * - ``zam_csr``
     - APB4 slave, control, error log, interrupt, counters, ECC injection
     - flops

RAMs
----

Every RAM sits behind the 1R1W wrapper ``zam_rf_1r1w``, which tiles the ASAP7 ``fakeregfile_128x64`` and ``fakeregfile_64x64`` macros in 64-bit columns. The macros have a registered read and a per-bit write mask. A read and a write of the same row in one cycle return the old data, so every user bypasses. Simulation uses behavioural models of the two macros in ``dv/models``. Arrays of at most 4,096 bits that need several reads or a match per cycle stay in flops.

Main path
=========

Accept
------

Ingress takes one request per cycle while it holds a free entry. The entry comes from a free bitmap with a registered find-first, so ``req_ready_o`` never depends on downstream logic. It is reset-gated rather than reset high, so it is high in the first cycle after reset. A short queue between ingress and the tracker absorbs the cycles in which the append stage holds. Illegal requests go straight to the response unit with their status and never enter a chain.

Append
------

The append stage looks up the line in the directory. On a miss it asks the fill engine for a victim way in the line's set. The fill engine picks by pseudo-LRU among ways that are not busy, preferring invalid ways and then unwatched ones, and commits the choice in the same cycle: the new line is installed as need-fill, its ReadUnique is queued, and a valid victim's address enters the pending-write-back table with its readout queued. A way is busy while it has a chain, a pass in flight, a fill, a readout, a recall or a first pass owed. When no way is free or the table is full, the append stage holds and counts a set-full hold cycle.

The op is linked at the tail of the slot's chain. In the same cycle the combiner decides whether it joins the slot's open tail group (same word, size and class, fewer than four members). Merging is therefore settled at link time. The combiner folds the operand into the group's combined value in a pipelined step and marks the group busy until the fold is written, and a busy group does not issue.

Issue
-----

Each cycle the tracker issues one group from the slots whose head group is ready: line valid, group not busy, no recall block and no FP interlock. A slot with its first pass owed wins. Issue reads the operand RAM and the group RAM and hands the pass to the line buffer. Issue is the only place where an op waits. After an FP pass the slot does not issue again for three cycles, so the next pass can take the FP result from forwarding.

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
   * - P6, P7
     - forwarding history over the bank read-during-write window

The pipeline never stalls. The write stage is at one depth for every op, so two passes never meet on a bank write port.

The old value at P2 comes from one of three sources: the low or the high word of the P3 result, or a value chosen at P1 from the bank and the older passes (with the FP word of the write stage). The ALU computes the add, the compare and the logic result for each source in parallel and picks the result afterwards, in one AND-OR level whose selects all come from registers. The loop from the P3 result back to itself is therefore one 64-bit add and that select.

Bank ports are shared by priority. The pipeline reads at P0 and writes at P5. Fill words and readout words use the ports it leaves free. A word that has waited 8 cycles makes the line buffer ask for an issue bubble.

Response
--------

The write stage sends the pass result (old value, compare outcome, status and member list) to the response unit. The old value goes into the result store under the group's head entry. The response unit then walks the members, and the combiner's split side forms each member's return value from the old value and the member's stored prefix. One response leaves per cycle. The head member is answered last, because its entry indexes the result store until the group is done. Each response frees its entry.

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

Slot states are invalid, need-fill, filling, valid and draining. An MSHR is freed in the cycle the last fill beat is accepted, because the data then sits in fill staging, and a freed MSHR sends the next waiting ReadUnique in the following cycle. The slot becomes valid when all eight words are in the banks. Fill words for a slot wait until its victim readout is complete.

The unit holds a line from the acceptance of its last fill beat until the acknowledge of its write-back. The pending-write-back table keeps the address of every line from victim choice or recall readout until its acknowledge. No ReadUnique goes out for a line in the table, nor for a line with a recall between acceptance and response.

The protocol model (``make model``) fixed the internal rules that the recall path needs. The recall lookup checks the pending-write-back table first, then the slots, and otherwise answers at once. A recall accepted in a cycle makes its way busy for victim choice in that cycle. An op appended in the cycle of a recall readout stays in the chain, and the slot returns to need-fill. Victims may take at most 28 of the 32 table entries, so every recall entry can place its write-back without waiting. The note on the protocol model lists all of them with their counterexamples.

A recall of a held line blocks issue for the slot unless its first pass is owed, waits for the passes in flight to leave the write stage, reads all eight banks in one bubble cycle, writes the line back from its own staging with priority on the write lanes, and answers after the acknowledge. A recall that arrives while the slot's fill is still staged forces the victim readout and the fill words through with bubbles, lets the owed first pass run and then reads out. A remaining chain goes back to need-fill and reacquires after the response.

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
     - lookup 2, first pass 1, drain 8, bubble and readout 2, ECC 1, lane 2, beats 2, staged fill forced through 4
     - about 22
   * - barrier release, 8 cycles
     - ingress 1, RMW 3, pending 1, arbiter 1
     - 6
