Frame replication and elimination
=================================

The unit ``nt_frer`` sits in cycle 12 of the classification pipeline, after the meter's verdict. It holds three tables with the same read-modify-write pipeline: the generators (``nt_frer_seqgen``), the individual states and the sequence states of the recovery functions (two instances of ``nt_frer_recovery``). The R-TAG is written on transmit by ``nt_egress_rtag``, one stage after the VLAN editor of every network channel. The rules seen from outside are in the interface reference, section Frame replication and elimination.

Modules
-------

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``nt_frer``
     - slot decode, scan pointer, tick counter, registers, the order individual, sequence, generator, counter events, command answers
   * - ``nt_frer_recovery``
     - configuration and state RAMs of one role, forwarding, the vector and match decision, scan checks
   * - ``nt_frer_seqgen``
     - number RAM, forwarding, increment
   * - ``nt_frer_pkg``
     - configuration record, operations, counter numbers
   * - ``nt_egress_rtag``
     - R-TAG insert, rewrite and strip on the transmit stream

Pipeline
--------

Every slot carries at most one operation to each table: a frame, a scan visit, or a command read or write. Frames come from ``early_rec`` in cycle 7. Scan visits and commands are taken from ``op`` in cycle 0 and delayed to cycle 7, so they meet frames in slot order.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Work
   * - 7
     - configuration and state RAM reads; a write command writes the configuration RAM here
   * - 8
     - configuration from the RAM, or from the write command of the slot
   * - 9, 10
     - carry
   * - 11
     - state resolved from the RAM data and the four decisions made since the read (newest wins); both deltas (against the resolved ``RecovSeqNum`` and against the number of the frame now in cycle 12) classified; timer and latent checks of a scan visit prepared, and the timer check against a frame passed by the slot now in cycle 12
   * - 12
     - the decision; the state is the newest decision when the slot before hit the same entry, otherwise the cycle 11 result; the RAM and the forwarding registers are written
   * - 13
     - record out, counter events formed, lost bits counted
   * - 14
     - ``recovery_ev``, ``individual_ev`` and ``seqgen_ev``

The RAM read in cycle 7 misses the writes made in cycles 7 to 11 of that slot. The write in cycle 7 itself is missed because the RAM returns the old contents on a read of the address written in the same cycle. The four forwarding registers hold exactly those writes when the slot reaches cycle 11, and the write made in cycle 11 is taken in cycle 12 through the loop. Only a 2:1 state select, the history bit test and shift, the balance add and the write-back select sit in the loop. The 16-bit subtractions, the range compares and the window of shifted-out bits are computed in cycle 11 for both possible values of ``RecovSeqNum``.

The loop was checked by reading and by syntheses of the unit alone, which found their latest paths outside it (known issues, Recovery decision loop timing). From the ``recent_state`` register it runs through the 2:1 select of ``cur``, then in parallel a 32:1 select of the history bit (five levels), a 32-bit shift by a registered amount (five levels) and the 20-bit saturating add of the balance, then the outcome selects of the operation into ``next_state``. The longest of these is the add, whose operands are a register and a registered step, followed by about four levels of select. That is a 20-bit add and some eight levels of logic, well under a 32-bit add stage with its select in the period, so the loop is left in one cycle and the pipeline keeps its one-frame-a-cycle forwarding. The sequence instance's enable comes from the individual instance's decision in the same cycle, which adds the individual history bit select (five levels) and two gates ahead of the sequence write-back select, in parallel with the sequence instance's own add.

A frame that does not take part (stream miss, bypass, earlier discard, or a sequence function behind an individual discard) still occupies its slot and writes back the state unchanged, so the forwarding logic does not depend on the decision. The individual decision gates the sequence write and the generator write in the same cycle with one AND each.

Scan and time
-------------

The scan pointer has ten bits: the high bit selects the individual states. It advances in every free slot that carries no command of tables 7 and 8, from the end of initialization. A visit resolves the state in cycle 11 and compares the elapsed ticks there. When the slot before it decided the same state, that decision is made in cycle 12 while the visit is in cycle 11, so cycle 12 takes the timer that decision left: the prepared check when the decision changed neither the pass time nor ``TakeAny``, no reset when it set ``TakeAny`` (a write), and, when it passed a frame, a check prepared in cycle 11 against that frame's time (``s12_now`` of the slot before, the tick count one cycle earlier). A reset is therefore never deferred to the next scan. The latent test and latent reset of a visit after a decision that changed the state wait for the next scan, because its balance and times may have moved. Ticks are counted by a 24-bit counter, and times in the state are 24 bits wide, so a period of up to 65,535 ticks compares without ambiguity as long as a scan takes under 16,711,680 ticks.

Under frames the scan takes one visit a maintenance slot. The bound on a scan in the interface reference follows from the receive rules and the pick bound of the ingress channels. Every pick was requested at most 26 cycles before it (16 in the four-port build), so any n consecutive cycles hold at most 9 ceil((n + 26) / 10) + 8 picks (5 ceil((n + 16) / 10) + 4), and the rest are maintenance slots. The smallest n that leaves k maintenance slots is at most 10k + 314 (2k + 28), which is 10,554 (2,076) cycles for the 1,024 visits of a scan.

Counters
--------

A frame updates the row of its individual function on ``individual_ev`` and the row of its sequence function on ``recovery_ev``, both from cycle 14 of its slot. Scan visits of either role count on ``recovery_ev``, so a maintenance slot gives the recovery family at most one update and leaves one of the family's two parts free for a row copy (flow meter unit, section Counter families). Lost numbers are the clear bits in the shifted-out window. Each event's are counted by its own population count in cycle 13 and sent as the byte amount of counter 4, which the statistics add to that counter.

Transmit stage
--------------

``nt_egress_rtag`` takes the editor's beats and finds the R-TAG position itself: 12 octets, plus 4 for each TPID at octets 12 and 16, and at octet 20 as well when the editor pushed a tag. The stage has no output register: an insert or a rewrite passes each beat to the MAC in the cycle it arrives, shifted by six octets from the tag on, and the last beat spills into one more beat when more than two octets remain; the input is held for that cycle. A strip needs the next beat to fill the current one, so a frame to be stripped leaves one beat later, and its last beat also spills into one more beat when more than six octets remain. The transmit length in ``tx_meta`` is set at sop from the parser's R-TAG flag and the masks. The host channel has no R-TAG stage.

Checks
------

``nt_frer_check`` is bound to each recovery instance. Its assertions state that a vector pass of a number at or behind ``RecovSeqNum`` had a clear history bit, that a match pass was not of ``RecovSeqNum``, that a passed number is marked as seen after the decision, and that two consecutive decisions on one function never pass the same number. ``nt_frer_cmd_check`` asserts that every command of tables 7 and 8 is answered once, in cycle 13 of its slot, that every other maintenance slot carries a scan visit, and that ``individual_ev`` carries only frames. ``nt_frer_scan_check`` is bound to the classification pipeline in the top-level builds, where the receive rules hold, and asserts that every scan ends within the bound of the interface reference, 10(1,024 + c) + 314 cycles in the eight-port build and 2(1,024 + c) + 28 in the four-port build, c being the commands of tables 7 and 8 it met.

Verification
------------

``make test-frer`` (history 32) and ``make test-frer_min`` (history 2) run ``tb_nt_frer`` against ``frer_ref_pkg``, a model of the algorithms written from the interface reference. The model is applied in slot order and predicts the discard and sequence number of every frame, every command answer, and every counter row. Reset timeouts are predicted only where they are certain; the model counts any frame in the window of one scan around a reset as an error of the stimulus. The cases are:

* vector and match recovery at history lengths 2 and 32 (2 only in the minimum build), with duplicates, out-of-order, rogue and tagless frames, and take-no-sequence,
* match functions at history lengths 8, 26 and 30 read in both roles after their ``TakeAny`` pass, whose history must read 0,
* two copies of each number from two ports hitting one function in back-to-back cycles,
* two frames of one function at every distance from 1 to 8 cycles,
* review case S1: the first copy of each number discarded by the meter, the second passed,
* individual recovery per member ahead of one sequence function, with a member that repeats frames, each frame counted in the rows of both functions,
* one function named as individual and as sequence function of the same frames, both outcomes in its row,
* generators across the wrap, software reset, and no number for a discarded frame,
* numbers across 65,535 with 65,535 lost, then a reset timeout after the wrap, a stretch just short of the reset period, and a second reset,
* latent error detection: no error with both paths, an error and ``FRER_LATENT`` with one path lost, then no error after the latent reset and a write-one-to-clear,
* 20,000 random frames on eight functions with mixed algorithms, losses, reordering, earlier discards, individual functions and generators,
* commands with bad arguments,
* full load: every function written with a latent reset period of one tick, then 32,000 slots with nine frames in every ten (the long-run limit of the receive rules) on streams with an individual function per path and a sequence function, while 64 functions with a reset period of two ticks, passed once at the start, must each be reset exactly once, between one tick short of the period and the scan bound of 10,554 cycles after the period (``make test-frer`` measured the last reset 8,274 cycles after the first frame, against a bound of 10,842).

``make model`` runs ``model/frer_pipeline.m``, which follows these stages cycle by cycle, the timer a visit takes from the decision before it included (see model/README.rst). The egress testbench checks the bytes of every transmitted frame against its own R-TAG insert, rewrite and strip rules, with random masks, sequence numbers and received R-TAGs.
