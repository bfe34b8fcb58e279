.. ----------------------------------------------------------------------------
.. verification.rst : test plan, checks and what was run
.. ----------------------------------------------------------------------------

############################
Heifer-SCL verification plan
############################

1 Approach
==========

The block has one transaction-level reference model, ``dv/model``, written in C from
the interface specification alone. It takes a job (mode, list size, budget, RNTI table,
descriptors and CORESET LLRs) and returns the exact record stream, and it exposes its
stages (code construction, rate recovery, one decode) for the unit benches. The
testbenches call it over DPI-C, and expected values come only from it, from py3gpp or
from hand-written expectations taken from the specification.

The stimulus comes from py3gpp 0.6.0 through NumPy (``dv/scripts``). Committed CORESETs
live in ``dv/tests/cases`` with their generator. Every bench runs with assertions on,
fixed seeds, random initial state (``--x-assign unique --x-initial unique`` and
``+verilator+rand+reset+2``) and a cycle watchdog.

2 Levels
========

The benches and checks are listed below. All run in ``make test`` unless marked.

+-------------------------+--------------------------------------------------------------------+
| Bench or check          | Scope                                                              |
+=========================+====================================================================+
| ``script/model``        | model against py3gpp: clean DCIs at every level, both sides of     |
|                         | the puncturing and shortening switch, repetition beyond 3N,        |
|                         | nrBCH MIBs, double precision at L = 1 against                      |
|                         | ``nrPolarDecode``, noise-only false alarms, and an independent     |
|                         | reading of the search rules                                        |
+-------------------------+--------------------------------------------------------------------+
| ``script/stimulus``     | committed jobs equal their generator, and every truth line is      |
|                         | decoded again with py3gpp                                          |
+-------------------------+--------------------------------------------------------------------+
| ``script/code-tables``  | generated tables and constructor output against py3gpp             |
+-------------------------+--------------------------------------------------------------------+
| ``mem``, ``mem_full``   | memory wrapper, macro and flop variants, also at 92 by 32 bits     |
|                         | (``mem_full``)                                                     |
+-------------------------+--------------------------------------------------------------------+
| ``code``                | code constructor against the model, every N from 32 to 512, all    |
|                         | rate-matching modes, PBCH, reset in mid-build                      |
+-------------------------+--------------------------------------------------------------------+
| ``rate``                | CCE buffer, bank array store, rate recovery and channel buffer     |
|                         | against the model, every level, full-scale LLRs, overflowing       |
|                         | streams, reset, with random core reads that deny store grants      |
+-------------------------+--------------------------------------------------------------------+
| ``core_path``,          | path unit against its own reference of specification sections      |
| ``core_path_l2``        | 11.12 and 11.13, at ``L_MAX`` = 8 and 2                            |
+-------------------------+--------------------------------------------------------------------+
| ``core``                | decode core beside the bank array against the model at L = 1 to    |
|                         | 8, N = 32 to 512, node shortcuts, ties, flagged paths, clean       |
|                         | codewords, cycle bound, with random store reads under the core     |
+-------------------------+--------------------------------------------------------------------+
| ``top``, ``top_l2``     | the block at ``L_MAX`` = 8 and 2 against the model (section 3)     |
+-------------------------+--------------------------------------------------------------------+
| ``make coverage``       | line and branch coverage and the cover points (section 5)          |
+-------------------------+--------------------------------------------------------------------+
| ``make formal``         | SymbiYosys proofs (section 6)                                      |
+-------------------------+--------------------------------------------------------------------+
| ``make mutants``        | 48 planted faults (section 7)                                      |
+-------------------------+--------------------------------------------------------------------+
| ``make link``           | link-level comparison, outside CI (section 8)                      |
+-------------------------+--------------------------------------------------------------------+

The unit benches run the tests below, named as in the test list of the Makefile.

+-------------------------+--------------------------------------------------------------------+
| Test                    | Purpose                                                            |
+=========================+====================================================================+
| ``mem/random``,         | random writes and reads of the macro and flop variants against a   |
| ``mem_full/random``     | reference array                                                    |
+-------------------------+--------------------------------------------------------------------+
| ``code/single``         | directed and random hypotheses one at a time, every N and          |
|                         | rate-matching mode that exists                                     |
+-------------------------+--------------------------------------------------------------------+
| ``code/stream``         | hypotheses back to back through the double buffer                  |
+-------------------------+--------------------------------------------------------------------+
| ``code/reset``          | reset in mid-build                                                 |
+-------------------------+--------------------------------------------------------------------+
| ``rate/directed``       | every level, both switch points, PBCH and repetition beyond 3N,    |
|                         | one hypothesis at a time, then DISCARD and streams that end        |
|                         | short, inside a store row and past 32 CCEs, each offered while     |
|                         | the one before is held                                             |
+-------------------------+--------------------------------------------------------------------+
| ``rate/random``         | random stream lengths and LLR profiles (full scale included),      |
|                         | random candidates and random core reads and writes, with the next  |
|                         | stream offered during a job. Every full CORESET has a candidate on |
|                         | its last CCE, so every seed reads the last store row               |
+-------------------------+--------------------------------------------------------------------+
| ``rate/small_codes``    | every payload size A at levels 1 and 2, with shortening and        |
|                         | puncturing, under random core reads that deny store grants, so     |
|                         | steps written over two cycles wait for their grant                 |
+-------------------------+--------------------------------------------------------------------+
| ``rate/reset``          | reset in mid-stream, in mid-fill and with the channel buffer full, |
|                         | each followed by a beat in the first cycle after reset             |
+-------------------------+--------------------------------------------------------------------+
| ``core_path/random``,   | random selections and parity checks against the bench's own        |
| ``core_path_l2/random`` | reference                                                          |
+-------------------------+--------------------------------------------------------------------+
| ``core/sweep``          | every list size and N, node shortcuts, ties, flagged paths and     |
|                         | clean codewords                                                    |
+-------------------------+--------------------------------------------------------------------+
| ``core/random``         | 240 random hypotheses                                              |
+-------------------------+--------------------------------------------------------------------+
| ``core/bound``          | 12 hypotheses of N = 512, L = 8, A = 140 back to back against the  |
|                         | 2,400-cycle bound                                                  |
+-------------------------+--------------------------------------------------------------------+
| ``core/holdoff``        | every outcome held for 100 to 900 cycles, so that the next decode  |
|                         | queues its requests behind it, with codes that fill the queue at   |
|                         | L = 1 through a rate-0 node and a rate-1 node of two payload bits  |
|                         | and level-4 codes that fill it through rate-0 nodes at every list  |
|                         | size. A last row held back for room, at a g after rate-1 bits and  |
|                         | in a cycle that claims the macro read port, must both be seen      |
+-------------------------+--------------------------------------------------------------------+

3 Top-level tests
=================

Every top-level test compares each record beat and TLAST with the model, checks the
record count, the counters, JOB_DONE and ``irq``, the truth lines of the stimulus, and
the cycle bounds of the specification while the output is ready. The tests are listed
below.

+--------------------------+--------------------------------------------------------------------+
| Test                     | Purpose                                                            |
+==========================+====================================================================+
| ``job_blind_l1`` to      | blind search at L = 1, 2, 3, 4 and 8 over CORESETs with DCIs at    |
| ``job_blind_lN``         | every level, noise-only candidates and wrong-RNTI DCIs             |
+--------------------------+--------------------------------------------------------------------+
| ``job_pbch_l1``,         | PBCH from ``nrBCH`` at L = 1 and 8                                 |
| ``job_pbch_l8``          |                                                                    |
+--------------------------+--------------------------------------------------------------------+
| ``job_corner_*``         | ties at the prune, CRC-flagged paths, full-scale LLRs, level 16,   |
|                          | the puncturing and shortening switch at L = 8, one RNTI matching   |
|                          | twice, overlapping candidates, noise at L = 8                      |
+--------------------------+--------------------------------------------------------------------+
| ``timing``               | worst-case set of 48 hypotheses, every N = 512, L = 8, A = 140     |
|                          | record spacing, and each descriptor as a job of its own            |
+--------------------------+--------------------------------------------------------------------+
| ``job_timing_worst``     | the same set as a job file                                         |
+--------------------------+--------------------------------------------------------------------+
| ``regs``, ``access``     | reset values, every access rule of specification sections 3, 4     |
|                          | and 6.4                                                            |
+--------------------------+--------------------------------------------------------------------+
| ``empty_job``            | empty-queue job, then a normal job                                 |
+--------------------------+--------------------------------------------------------------------+
| ``desc_rules``           | duplicates, invalid descriptors sharing keys, budgets 0, 1, H,     |
|                          | 48 descriptors and a refused 49th push                             |
+--------------------------+--------------------------------------------------------------------+
| ``pbch_rules``           | refused PBCH START, short streams giving INVALID, budget ignored   |
+--------------------------+--------------------------------------------------------------------+
| ``start_order``,         | START before and during a stream, back-to-back jobs, a second      |
| ``stream_rules``         | stream held off, DISCARD, overflow, DISCARD in the TLAST cycle     |
+--------------------------+--------------------------------------------------------------------+
| ``reset_mid``,           | reset in mid-job with traffic on all ports, and an APB access and  |
| ``reset_decode``         | an input beat in the first cycle after reset                       |
+--------------------------+--------------------------------------------------------------------+
| ``backpressure``,        | output held for thousands of cycles with records of different      |
| ``holdoff``              | sizes behind it, then random ready                                 |
+--------------------------+--------------------------------------------------------------------+
| ``random_job``,          | random jobs back to back, random list sizes, stream gaps and       |
| ``random_list``          | backpressure                                                       |
+--------------------------+--------------------------------------------------------------------+
| ``irq_race``             | W1C and DESC_PUSH against the cycle a job ends                     |
+--------------------------+--------------------------------------------------------------------+
| ``noise_l8``             | noise CORESETs at L = 8 with all 32 entries enabled, no FOUND      |
+--------------------------+--------------------------------------------------------------------+
| ``contention``           | level-8 and level-16 candidates, some repeating past N and some    |
|                          | starting inside a store row, decoded right behind N = 512          |
|                          | hypotheses, so their rate recovery meets the core's macro reads,   |
|                          | with the output always ready and under backpressure                |
+--------------------------+--------------------------------------------------------------------+
| ``chan_columns``         | level-1 and level-2 candidates with shortening and with puncturing |
|                          | decoded right behind an N = 512 decode, so their two-cycle         |
|                          | channel-buffer steps wait on the core's macro reads                |
+--------------------------+--------------------------------------------------------------------+
| ``stream_edges``         | streams of 1, 27, 81, 189, 405, 431, 432 and 433 beats and a       |
|                          | stream after DISCARD, each followed by a job over its last whole   |
|                          | CCEs                                                               |
+--------------------------+--------------------------------------------------------------------+
| ``reset_edges``          | reset in mid-stream and during an N = 512 decode, then an APB      |
|                          | access and a stream beat in the first cycle after reset and a      |
|                          | job whose records depend on the first store row                    |
+--------------------------+--------------------------------------------------------------------+
| ``clean_sizes``          | DCIs encoded in the bench at the payload edges of every level      |
|                          | (K = E at level 1, A = 139 and 140 at level 2, A = 12 at every     |
|                          | level) with correct signs at full scale, wide and small            |
|                          | magnitudes, and some with 4 percent sign errors, at list sizes     |
|                          | 1 to ``L_MAX``, each clean one FOUND with its payload and RNTI     |
+--------------------------+--------------------------------------------------------------------+
| ``end_restart``          | START swept across the cycle in which a PBCH or a PDCCH job ends,  |
|                          | with the next CORESET held behind the job, so a START in the first |
|                          | idle cycle meets the stream's first beat                           |
+--------------------------+--------------------------------------------------------------------+
| ``overflow_race``        | W1C of STREAM_ERR swept across the cycle in which the 433rd beat   |
|                          | sets it and across the 434th beat, which must not set it again     |
+--------------------------+--------------------------------------------------------------------+
| ``tlast_start``          | START placed from three cycles before to two cycles after the      |
|                          | TLAST beat of streams of 1, 9, 31 and 32 CCEs, the first           |
|                          | descriptor being a DCI encoded in the bench on the last CCE        |
+--------------------------+--------------------------------------------------------------------+
| ``reset_end``            | reset swept across the end of a job, from before its record        |
|                          | leaves to after JOB_DONE, with the beats out before it checked as  |
|                          | a prefix of the model's record, then a first-cycle APB write and   |
|                          | stream beat and a job over the new stream                          |
+--------------------------+--------------------------------------------------------------------+
| ``irq_cross``            | W1C writes of several causes swept across the cycle in which       |
|                          | STREAM_ERR or JOB_DONE is set, where the other written causes must |
|                          | clear and the event's own bit stay set, and an empty job's         |
|                          | JOB_DONE set in the cycle of a stream's STREAM_ERR with a W1C of   |
|                          | every cause in that cycle                                          |
+--------------------------+--------------------------------------------------------------------+
| ``job_boundary``         | counters kept over refused STARTs and idle commands, locked writes |
|                          | refused from the second cycle of a job, CNT_CYCLES counting every  |
|                          | busy cycle, and back-to-back reads swept across the end of a job,  |
|                          | where BUSY, QUEUE_COUNT, JOB_DONE and the final counters must      |
|                          | change in one cycle                                                |
+--------------------------+--------------------------------------------------------------------+
| ``stream_status``        | STATUS read back to back on both phases across streams of 1, 2, 3, |
|                          | 13, 14, 27, 432 and 433 beats, where RECEIVING, LOADED and         |
|                          | CCE_COUNT must follow the first beat and the TLAST beat, a one-    |
|                          | beat stream never shows RECEIVING and no beat is stalled           |
+--------------------------+--------------------------------------------------------------------+
| ``shared_key``           | 48 descriptors of one key over lists with and without the DCI's    |
|                          | RNTI and a list with no enabled entry, under backpressure, with    |
|                          | budgets 0 and 1 and a second key, two members at indices 20 and 47 |
|                          | among invalid descriptors, and PBCH jobs at other list sizes in    |
|                          | between                                                            |
+--------------------------+--------------------------------------------------------------------+
| ``tied_paths``           | sets of two or four codewords that agree on every soft bit the     |
|                          | candidate keeps and pass the CRC under different RNTIs, so their   |
|                          | paths end with equal metrics, decoded at every list size with      |
|                          | members through every list, beside all-zero and ternary            |
|                          | candidates, and a PBCH block of two tied MIBs. A FOUND record must |
|                          | carry a word of its list at metric zero                            |
+--------------------------+--------------------------------------------------------------------+
| ``cce_edges``            | DCIs encoded in the bench that end on the last loaded CCE at both  |
|                          | ends of each level's payload range, with the stream ending inside  |
|                          | the next CCE, descriptors one CCE or one payload bit past the      |
|                          | limits, and output stalls of hundreds of cycles inside records     |
+--------------------------+--------------------------------------------------------------------+
| ``tail_members``         | queues whose last 0, 1, 8 or 46 entries are further members of the |
|                          | first hypothesis, behind an INVALID record or an early-stopped     |
|                          | decode, so the job's last record leaves before the scan passes     |
|                          | them, with the end of the job held to 8 cycles after that record   |
+--------------------------+--------------------------------------------------------------------+
| ``soak``                 | 200 random steps against the model: random jobs over the committed |
|                          | CORESETs and over noise, DCIs and MIBs encoded in the bench with   |
|                          | overlapping candidates, shared keys and a repeated RNTI value,     |
|                          | refused STARTs, budgets 0 to 63, streams before, during and after  |
|                          | START and past 32 CCEs, the next CORESET held behind a job,        |
|                          | DISCARD, idle commands, and resets that cut a job, each followed   |
|                          | by an APB write and a stream beat in the first cycle after it.     |
|                          | STATUS, the counters, the interrupt registers, JOB_CFG, the queue  |
|                          | and the RNTI table are read at random during the jobs, locked      |
|                          | writes are tried while a job's last record is held, and irq is     |
|                          | checked after W1C and enable writes between steps                  |
+--------------------------+--------------------------------------------------------------------+

The ``L_MAX`` = 2 build (``top_l2``) runs ``regs``, ``access``, ``desc_rules``,
``pbch_rules``, ``random_list``, ``reset_mid``, ``contention``, ``chan_columns``,
``clean_sizes``, ``job_boundary``, ``shared_key``, ``tied_paths``, ``cce_edges``,
``job_blind_l1``, ``job_blind_l2``, ``job_blind_l4``, ``job_pbch_l1`` and ``soak``. There
the START of ``job_blind_l4`` (L = 4) must be refused with CONFIG_ERR, as the model expects.

4 Assertions
============

Bound checker modules in ``rtl/checkers`` hold the concurrent assertions and are bound
in every bench that holds their unit. The four invariants of the specification are
asserted as follows.

- Live paths after the q-th selection are exactly min(2^q, L) (path checker).
- Every LLR and partial-sum row is written with a reference count of one, derived from
  the pointer tables (core checker).
- A FOUND record names an enabled entry of its list (entry 0 for PBCH), and its payload
  and metric are those of a live lane whose CRC-attached block leaves that entry's RNTI
  as the CRC24C remainder (zero for PBCH). No lower enabled entry of the list passes
  for that lane. ``RNTI_ENTRY`` and ``METRIC`` are zero in every other record (result
  builder checker).
- Each descriptor yields exactly one record, and the job ends only when all are out
  (scheduler checker).

The result builder checker rebuilds each lane's block from the decided bits, parents
and live lanes of the core's decide port, and divides it by g(x) itself, so the FOUND
check does not rely on the path unit's accumulators, masks or payload bits. It reaches
the decide port and the RNTI values through ``hfs_top``, so it is bound in the
top-level benches only. It does not check that the winner has the lowest metric among
the passing lanes, nor that a NOT_FOUND record had no passing lane, and it takes the
decide port's parents as given. Those are covered by the comparison with the model.

The handshakes (APB, both streams, hypotheses, code tables, channel buffer ownership,
decisions, outcomes, record commands) and the FIFOs carry their own assertions.

The shared macros of the bank array carry the following assertions (bank, front and core
checkers).

- No store read is granted in a cycle with a core macro read, and one is granted in
  every other cycle that has a store read request.
- Every granted store read is captured in the next cycle, and a request holds until it
  is granted.
- No store row is written while LOADED is set, a job holds the buffer or the core
  decodes, and the core writes only while a job holds it.
- LLR writes stay in macro rows 0 to 14 and store writes in rows 15 to 31, and every
  macro read or write has a client.
- A stream's last store row is written with its TLAST beat, and every row is written
  before the job takes the buffer and before the first store read.
- Every store and LLR read returns the last row written there (shadow copies).
- An LLR row is written one cycle after its execute cycle with a reference count of
  one, no remap falls between the two, and the second bypass is taken exactly when a
  read issued in the write cycle hits the written row.

The channel buffer and the steps of rate recovery that are written over two cycles
(double steps) carry the following assertions (front and rate checkers). The rate
checker is bound in the rate and top-level benches.

- Every quad of the channel buffer, named by row and column, is written at most once
  per fill, and at ``fill_done`` the written quads are those of positions 0 to 127, 255
  or 511 (``a_write_once``, ``a_fill_complete``).
- A step is marked double exactly when one of its quads shares a column with an
  earlier quad of the step (``a_double_mark_matches``), only at N = 128 and 256
  (``a_double_small_codes``), and only when it combines no repeated copies
  (``a_double_has_one_copy``).
- No two quads that share a column are written in the same cycle
  (``a_column_once``).
- The fetch register is empty in the cycle after a double step leaves it
  (``a_gap_after_double``). No step reaches the write registers while the second half
  of a double step is pending (``a_no_capture_while_pending``), and the second write
  cycle has the write stage to itself (``a_second_write_alone``).

Four one-line faults of the two-cycle write were applied to copies of the tree with the
rate checker removed: no gap after a double step, a double mark from the group number
alone, late quads never written, and no step ever marked double. Each was stopped by
``a_write_once`` or ``a_fill_complete`` in ``rate/small_codes.1`` and
``top/chan_columns.1``, and with every assertion switched off
(``+verilator+noassert``) both tests still failed each fault on a data mismatch against
the model. ``top/contention.1`` passed under all four, because its candidates all have
N = 512.

5 Coverage
==========

``make test`` builds every Verilator bench once with line and user coverage and runs
each test there, and ``make coverage`` merges the data of those same runs and counts the
line points of ``rtl/*.sv`` other than the generated table package. Verilator's line
points include every arm of ``if``, ``case`` and ``?:``, so the figure covers lines and
branches together. Each exclusion is listed with its reason in
``dv/coverage/exclusions.txt``. The target fails below 90 percent or when a cover point
is missed.

The 48 cover points are in ``rtl/checkers/hfs_cover_checker.sv``: each aggregation level
and PBCH decoded, list sizes 1, 2, 3, 4 and 8, puncturing, shortening, repetition and
repetition beyond 3N, each record status, a shared hypothesis, the budget reached, the
output held (also inside a record), a refused push and refused STARTs, stream overflow,
DISCARD, W1C meeting an event, reset in a job, early stop with one and with several
paths, rate-1 forks and bits, rate-0 nodes, ties at the prune, a store read denied by a
core read, a store read granted while the core decodes, a stream ending in the middle of
a store row, a read of the last store row, a second channel write cycle at N = 128 and
at 256, each with puncturing and with shortening (``c_double_write_n128_puncturing`` to
``c_double_write_n256_shortening``), a double step whose store read is denied
(``c_double_step_read_denied``), and a macro read claimed in a cycle whose last row is
held back for request room (``c_read_claim_row_held``).

Three points are excluded because proofs of ``make formal`` show that no input reaches
them (section 6). They are listed below.

==========================================================================  ==========================================
Point                                                                       Proof
==========================================================================  ==========================================
``hfs_sc_sequencer``, no push in ``WALK_FORK``                              ``hfs_walk_waits/fork``
``hfs_sc_sequencer``, a request queued in ``WALK_END``                      ``hfs_walk_waits/end`` with
                                                                            ``hfs_walk_order/prove``
``hfs_search_scheduler``, PBCH record scan with the command slot taken      ``hfs_search_scheduler/slot``
==========================================================================  ==========================================

The other wait arms of the walk open only while the result builder holds an outcome,
which the decode-core bench does in ``core/holdoff`` and the top-level bench under
backpressure.

6 Formal
========

``make formal`` runs SymbiYosys on harnesses in ``dv/formal`` that hold immediate
assertions. Every property also exists as concurrent SVA in a bound checker, in the
unit's own checker or in ``rtl/checkers/hfs_formal_mirror_checker.sv``, and runs in the
top-level benches. An undecided proof, an error or a time-out fails the target. The
tasks are listed below.

================================  ==================================================  ===================
Unit                              Properties                                          Method
================================  ==================================================  ===================
``hfs_result_fifo``               order kept, nothing lost or duplicated (tracked     k-induction, k = 20
                                  beat), level and flags exact, output held under
                                  backpressure, nothing taken in reset
``hfs_desc_queue``                count follows pushes and clears, entries hold what  k-induction, k = 4
                                  was pushed, a full queue is unchanged by a push
``hfs_chan_buffer``               ownership set by ``fill_done`` and cleared by       k-induction, k = 4
                                  ``release_buf``, reads on both ports return the
                                  data written before ``fill_done``, with free
                                  writes of one row per column a cycle
``hfs_cce_buffer``                ``s_axis_tready`` rule, LOADED, RECEIVING and       k-induction, k = 4
                                  CCE_COUNT against a reference, one STREAM_ERR at
                                  beat 433, store row writes with their zero
                                  padding, the grant rule and the read data after a
                                  grant, against a store model whose read port the
                                  core takes at will
``hfs_regs``                      ``pready``, every ``pslverr`` cause, locks,         k-induction, k = 6
                                  commands, W1C with the event winning, registered
                                  ``irq``
``hfs_search_scheduler``          one record per descriptor in order, members of a    k-induction, k = 2
                                  hypothesis placed together, budget, hypotheses in
                                  queue order and in step for both consumers, take
                                  and hold, progress within 4·count + 8 cycles, for
                                  jobs of up to 9 descriptors
``hfs_ownership``                 every LLR and partial-sum row of                    proof by abc pdr
                                  ``hfs_sc_datapath`` and ``hfs_psum_network`` is
                                  written only while the writing lane alone
                                  references it, at ``L_MAX`` = 4 for N = 32 to 512,
                                  with the operations, remaps, combines and starts
                                  free within the sequencer's rules and the macro
                                  write one cycle late
``hfs_progress``                  the decode core at ``L_MAX`` = 2, N = 32 and 64,    k-induction, k = 6
                                  with free code tables, keeps the rules that the
                                  ownership proof assumes and ends a decode within
                                  231 cycles at N = 32 and 457 at N = 64 with the
                                  outcome always taken (``prove``, ``prove_n64``),
                                  or within 237 and 463 cycles in which no outcome
                                  is held with the builder's ready free
                                  (``hold_prove``, ``hold_prove_n64``), where the
                                  specification's bound scaled to N = 32 is 311
``hfs_walk_waits`` (fork)         the decode core at ``L_MAX`` = 8 with free node     proof by abc pdr
                                  types, every code size and the outcome taken at
                                  will: every fork request of the walk finds room
                                  in the request queue and a ready fork
``hfs_walk_waits`` (end)          the same: a request is queued at the end of a       proof by abc pdr
                                  decode only in a decode with no accepted
                                  selection, and an answered leaf implies an
                                  accepted selection
``hfs_walk_order``                the sequencer alone at ``L_MAX`` = 8 with free      k-induction, k = 3
                                  inputs, every code size and one parity leaf whose
                                  every node is mixed: a decode ends only after a
                                  leaf has been answered
``hfs_search_scheduler`` (slot)   the PBCH record scan always finds the command       proof by abc pdr
                                  slot free
================================  ==================================================  ===================

The scheduler harness closes its induction with a model of the search rules of the
interface specification (section 7). From the queue as the scheduler classified it, the
model finds the first member of every hypothesis, the hypotheses within the budget and
the position at which each descriptor's record belongs. The invariants tie the issue
scan's position, covered set and count, and the record scan's position, covered set,
count and pending members, to that model, and they give the set of records ordered so
far, with the command in flight as the latest of them and the last record taken as the
latest of those accepted. Progress rests on a potential that falls in every cycle in
which the consumers are ready and the builder is drained whenever it can be. It allows
four cycles for each position left to the issue scan, and two for each position plus one
for each record left to the record scan. The same rules are concurrent assertions of
``hfs_search_scheduler_checker`` (``a_record_state_legal`` to ``a_job_potential``), so
they hold in every test.

The proof covers jobs of up to 9 descriptors in the scheduler with its full queue of
48, and the queue entries past the ninth are zero. Three descriptors are the least at
which two members of one hypothesis meet a third descriptor under the budget, and nine
put a member in the second group of eight of the lowest-member search. The harness
assumes that START comes only while idle and with a valid configuration, that the
configuration and the queue stay steady through a job, that the CORESET loads only while
the buffer is free and not held, and that the builder is not drained in the cycle after
it accepts a command. In ``make formal``, two tasks at a time, the prove task took 42 s
and the cover task 51 s. At 17 descriptors the proof took 200 s, and at 48 the induction
step did not finish in 15 minutes.

Planted one-line faults in a copy of the scheduler were run against the proof. Each of
the five below leaves the induction undecided, so the task fails. A bounded run of the
original properties alone from reset then gives the failing trace named in the table,
at 9 descriptors within 20 cycles, or for the last fault at 2 descriptors within 24.

=================================================  =====================================
Fault                                              Failing trace
=================================================  =====================================
Record scan does not mark a placed member covered  a descriptor gets a second record
Issue scan stops only past ``BUDGET``              one hypothesis more than the budget
Lowest-member search never picks bit 0 of a group  members out of index order
Issue leaves its wait when the constructor takes   the consumers fall out of step
Record scan stays at a covered position            the job outlives 4·count + 8 cycles
=================================================  =====================================

The PBCH slot property is proved in a task of its own, on a harness
(``hfs_search_scheduler_slot_formal``) in which every input, the whole queue of 48
included, is free in every cycle and only the busy flag and the buffer state are kept
as the registers and the CCE buffer keep them. It passes in about 35 s. With the
command-slot term removed from the scheduler's end-of-scan condition in a copy, it
fails at step 9.

The ownership harness drives the pointer logic with free inputs, so it covers orders of
operations that no test reaches. Its rules on the inputs (operations are runs of rows of
one stage, starts and remaps only with nothing in flight, every parent of a live lane was
live) are asserted on the real sequencer and path unit by the core checker in every test
and by the progress harness.

The progress harness closes its induction by tying the cycles spent at the current
node to an exact count in every wait state of the sequencer, with each selection or
rate-1 result in flight only in the state that awaits it. A potential made of the cost
still allowed to the rest of the walk falls in every counted cycle. Lowering the
weight of a split, a rate-0 node, a leaf or a rate-1 node by one makes both inductions
fail, so those weights are exact at N = 32. The start and end weights are not tight.
Both tasks still pass with the start weight at 2 and the end weight at 4 (each lowered
alone), so the bounds of 231 and 237 are at least two cycles above the longest decode.

At N = 64 the root's f and g take two rows each, and every other operation one. The
harness charges the f's second row to the root and the g's second row to the root's
right child, which it takes as reached at the g's first row, so the counts stay exact.
The weights were not lowered one by one at N = 64, but with the row charge removed
``prove_n64`` fails. The N = 64 tasks check the proved figure against 2,400 cycles, the
specification's bound at N = 512, because none is given at N = 64. Past N = 64 nodes
below the root have operations of several rows, which the harness does not model.

In the ``prove`` task the outcome is taken in the cycle it is offered, so the request
queue is always empty. The ``hold_prove`` task sets the harness parameter ``HOLD``, which
makes the builder's ready a free input, so the previous outcome can be held for any
number of cycles while the next decode runs. Its DEC_START then waits at the queue head,
requests queue behind it, and the walk goes on until it waits for a selection or finds
the queue full. The harness calls a cycle in which the walk waits only for the queue a
stall. The count at the current node stands still in a stall, so the exact counts above
still hold, and a stall in a cycle in which the outcome is not held counts as excess. The
decode count skips the cycles in which the outcome is held (valid and not ready). The
induction shows that the count plus the potential never exceeds the bound with the
outcome taken (231 at N = 32) plus the excess, and that the excess plus a backlog measure never exceeds six. The measure is the number of
queued requests and rows in flight, plus two while the previous outcome is still valid.
The queue invariants give the order of its contents: DEC_START only at the head and only
until the path unit takes it, and a selection or DEC_END only last and only in the state
that awaits it. They also tie the path unit's list size and lanes to the sequencer's
once DEC_START is taken. Because the builder's handshake rules are not assumed, the proof
holds for any pattern of ready, and a decode never hangs while the builder takes
outcomes. All tasks run the same assertions. Without ``HOLD`` the harness also asserts
that no backlog ever forms, which brings the rules back to their form with an empty
queue, and the excess stays zero. The ``hold_cover`` and ``hold_cover_n64`` tasks run to
depth 36, because a held outcome needs a decode before the one that waits for it. They
reach a decode that ends after stalls outside a held outcome, a leaf with the queue full
and a stall of the rate-1 bits. The run times of one full ``make formal``, two tasks at
a time, are given below.

======================  ==========
Task                    Time
======================  ==========
``prove``               13 s
``cover``               22 s
``hold_prove``          29 s
``hold_cover``          60 s
``prove_n64``           20 s
``hold_prove_n64``      50 s
``hold_cover_n64``      126 s
======================  ==========

The core checker asserts the same rules in every bench that binds it. With the rules
below added, ``core/sweep.1``, ``core/random.1``, ``core/bound.1``, ``top/backpressure.1``,
``top/holdoff.1`` and ``top/job_blind_l2.1`` were run and pass. The wait lengths with no outcome
held are ``a_leaf_time``, ``a_settle_time``, ``a_fork_time`` and ``a_bits_time``. The
queue order, the opening of a decode and the stalls behind a held outcome are
``a_queue_pending_room`` to ``a_excess_budget``, with the waits counted without stalls
(``a_leaf_stall_time``, ``a_fork_stall_time`` and ``a_finish_time``). The rows of the
root's f and g are ``a_issue_from_root``, ``a_root_f_rows`` and ``a_root_g_rows``, which
hold at every N. The cost measure and its weights hold only at N = 32 and 64, so they are
not in the checker.

Planted one-line faults in a copy of the core were run against ``hold_prove``. Each of
the four below leaves the induction undecided, so the task fails. A bounded run of the
same harness from reset then gives the failing trace named in the table, within 30
cycles. The ``prove`` task passes on all four, because each shows only behind a held
outcome or with ready low. The request-room fault also fails ``hold_prove_n64``. Built
into the core bench, the same fault passes ``core/sweep.1``, ``core/random.1`` and
``core/bound.1`` with no assertion failing, so those tests do not fill the request queue
behind a held outcome, and only the proof covers that case.

============================================================  ===================================
Fault                                                         Failing trace
============================================================  ===================================
Path unit takes requests only while the builder is ready      requests queue with no outcome
                                                              held, at cycle 6
Outcome is taken only while no request waits                  a stall counted before the decode
                                                              is opened, at cycle 21
Request room allows one request more than the queue holds     queued requests and rows in flight
                                                              exceed the queue, at cycle 22
End state leaves with one request still queued                the next decode overruns a node's
                                                              weight, at cycle 24
============================================================  ===================================

The walk waits harness takes the node types as free inputs in every cycle, so its proofs
hold for every table the constructor can build and for many it cannot. Its only rules on
the inputs are those that the code checker asserts of a table set (size in range, held
until done). The fork proof shows that the queue always has room when the walk reaches a
rate-1 node, because the last row that leads there reserves a slot for every result
still to come. The end task and the walk order harness together show that no request is
queued when a decode ends. The first selection of a decode waits until a held outcome is
taken, and after it the queue never stores a request. Every table holds the 24 CRC bits
as parity leaves, and a node above a parity leaf is mixed, so the walk stops at one of
them for an answer before it can end. The walk order harness assumes exactly that, and
the code checker asserts it in every test that holds the constructor
(``parity_leaf_count``, ``parity_node_mixed_a`` and ``parity_node_mixed_b``). Its induction rests on invariants that tie the walk's
position to the parity leaf until a leaf is answered: the walk has not passed it, and the
node held, its right child and every right sibling still to come look up as mixed when
they hold it. The core checker asserts the result (``a_end_queue_empty``) and the fork
room (``a_fork_room``) in every test, and the scheduler checker the PBCH slot
(``a_pbch_slot_free``).

In a ``make formal`` run at two jobs the fork, end and slot proofs took 17, 213 and
4 seconds, the walk order proof 4 seconds and the walk waits cover task 63 seconds.

Each of these proofs was shown to fail under a one-line fault of the sequencer or the
scheduler, applied to a copy of the tree. The faults are listed below with the step of
the failing trace. The walk order fault was run as a bounded check to depth 30 of the end
property alone, so that the trace ends in ``WALK_END`` with no leaf answered rather than
at an invariant.

==============================  ===============================================  ==========
Proof                           Fault                                            Fails at
==============================  ===============================================  ==========
``hfs_walk_waits/fork``         request room test ``<`` made ``<=``              step 28
``hfs_walk_waits/end``          every push stored (``assign store = push;``)     step 26
``hfs_walk_order/prove``        a leaf goes to ``WALK_COMPLETE``, not            step 19
                                ``WALK_LEAF``
``hfs_search_scheduler/slot``   ``&& !cmd_valid_q`` of ``scans_done`` made       step 10
                                ``&& 1'b1``
==============================  ===============================================  ==========

Each ``.sby`` file also has a cover task that shows its harness reaches the states the
properties are about.

7 Mutants
=========

``dv/mutants/mutants.tsv`` holds 48 deliberate one-line faults. The first 30 were drawn
once with ``shuf`` over the unit files, half in control logic, and two more were drawn
in the bank array when it was added, one in control logic and one in the datapath. Row
m21 left the table when its line in the interleaver table went away, and a third draw
over the rewritten rate recovery and channel buffer added m33 in control logic. A
fourth draw added m34 to m49 over the PDCCH demodulator's units, eight in control logic
and eight in the datapath, each against a test of the ``demod``, ``demod_backend`` or
``demod_emitter`` bench. Each is
applied to its own copy of the tree and run against the test named in its row. A build
error or a time-out is not counted as a kill. At most two survivors may be waived, each
with its reason in the table. One row is waived: m40 changes the reset value of the
noise unit's fallback flag, which the demodulator's registers copy only in the cycle in
which a load ends and which is written then, so no port can show it.

Rows m01 and m11 change the reset value of a register whose value cannot reach a port
(the CCE buffer's read alignment and the sequencer's decided bits). They are proved
equivalent with eqy instead of being run. Each proof compares the whole unit, with its
interfaces on flat ports, against the unmutated unit. It shows that every output bit of
the mutant equals the original's in every cycle in which the original's bit is known,
for any inputs and any power-up state of the mutant. The original's flops start
unknown, so its outputs become known only through reset. No rule on the inputs is
assumed. Every partition of a proof is closed by ABC's PDR, which is unbounded. A
planted change that exposes the mutated register is then applied on top of the mutant,
and the same proof must give a counterexample, or the row fails. The claim, the
matching and the controls are given in Mutation testing, section 5. The two proofs and
their controls add about 100 s to ``make mutants`` at two jobs.

A copy keeps only its logs once its row has a result, so the run holds the objects of
about half as many builds as it has jobs. A build error is reported with the first
system or compiler error of its logs, which tells a full disk apart from a mutant that
does not compile.

8 Link level
============

``make link`` compares the bit-true model at L = 8 with its double-precision decode
over AWGN QPSK at three points, 2,000 frames per Es/N0 value, and runs the RTL on 300
of those frames against the model. It is not part of CI because it takes several
minutes.

9 PDCCH demodulator
===================

9.1 Approach
------------

The demodulator has its own reference model in ``dv/model`` (``hfs_demod_*.c``),
written in C from the demodulator interface specification alone. It takes the
configuration registers, the input beats and the image commands, and returns the
images, the measurement registers and the noise flags. It also has a double-precision
mode and a perfect-knowledge mode for the link comparison, stage probes for the unit
benches, and a stimulus generator of random legal loads (QPSK data, the DMRS, a flat or
three-tap channel per antenna, AWGN and 16-bit rounding), so the benches need no files
for random tests. The benches call the model over DPI-C.

The chain cases in ``dv/tests/cases/demod_*.load`` are made independently of the model
by ``dv/scripts/gen_demod_cases.py``. It encodes DCIs with the decoder's stimulus chain,
scrambles, modulates and maps them by TS 38.211 sections 7.3.2.3 to 7.3.2.5 on top of
py3gpp's ``nrPRBS`` and ``nrSymbolModulate``, adds the DMRS of section 7.4.1.3, passes
every antenna through AWGN or a three-tap Rayleigh channel and rounds to 16 bits. Each
case lists the decoder jobs and the DCIs that must be found or must not.

9.2 Benches and checks
----------------------

The benches and checks are listed below. All run in ``make test``.

==========================  ==========================================================
Bench or check              Scope
==========================  ==========================================================
``script/demod-model``      DMRS and scrambling sequences against ``nrPRBS``, the LS
                            estimate against double precision on every pilot phase,
                            every stage against a Python reading of the
                            specification, the legality rules, the bit-true against
                            the double-precision mode, and the bundle owners and
                            candidate order against TS 38.211 section 7.3.2.2
``script/demod-stimulus``   committed cases equal their generator, the DMRS equals
                            ``nrPRBS``, the candidate order equals the
                            specification's, and every DCI of every case decodes as
                            its expectation says in floating point with perfect and
                            LS channels, with 6-bit LLRs and with 3 dB of margin
``demod_backend``           estimator, combiner and noise unit against the model,
                            with the bench as intake, DMRS generator, ring, store and
                            registers, random stalls, a full ring, cancels and reset
``demod_emitter``           emitter against the model, every level and size, random
                            store contents and gains, n_shift edges, ABORT and reset
                            in an image, random TREADY
``demod``                   the block against the model (section 9.3)
``chain``                   ``hfs_demod_top`` into ``hfs_top`` on every committed case,
                            and a reset of both in an image
==========================  ==========================================================

9.3 Top-level tests
-------------------

Every test of the ``demod`` bench checks each image beat and TLAST against the model,
the measurement registers and noise flags after every good load, and ``irq`` in every
cycle against the enabled status bits of the cycle before, low throughout reset. The
bench reads ``IRQ_STATUS`` and ``IRQ_ENABLE`` for this check through a read-only
backdoor into the register unit. It also derives section 10 of the specification again
itself and holds the model to it. The tests are listed below.

====================================  ==================================================
Test                                  Scope
====================================  ==================================================
``single``, ``random``                random legal configurations and channels, several
                                      levels per load, random backpressure on both
                                      streams
``regs``                              every register, reset values, access rules
``config_error``                      START refused for every illegal condition
``start_refused``                     START refused during a load, an image and with a
                                      command queued
``config_writes``                     configuration written between images and during
                                      one
``image_drop``, ``image_refused``     commands dropped or refused with IMAGE_ERROR
``length_error``                      early and missing TLAST, the drain
``abort_load``, ``abort_image``       ABORT before the first beat, in a load, in images
``noise_flags``                       NOISE_FALLBACK, NOISE_ZERO and both together
``reset_load``, ``reset_image``       reset in a load and in an image, and an access on
                                      every port in the first cycle after it
``races``                             the requests of specification section 8, cycle
                                      by cycle
``handler``, ``shift``                the DR-14 handler sequence and the DR-15 shifts
``timing``                            the cycle figures of specification section 11
``corner_*``                          non-contiguous maps, one-RB regions, truncated
                                      windows, every legal (duration, L_b, R), 1 and 32
                                      CCEs, one candidate, full-scale input, zero noise
``soak``                              a random mix of loads, errors, ABORTs and resets
                                      of one to six cycles
====================================  ==================================================
