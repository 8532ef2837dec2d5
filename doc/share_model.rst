================================
Quinebaug-LDPC Fair-Share Model
================================

1. Model
========

The fair-share rules are chosen on a pass-level model of the scheduler, run by
``qld_ref share`` (model/qld_share_model.cpp). It steps one cycle at a time and
follows every context, queue, load, pass and output packet, but it treats a
pass as S issue slots with no datapath behind it. A run of one scenario takes
under a second once its job lengths are known, so every scenario of section 3
runs under every rule set of section 4 in a few seconds.

1.1 What Is Simulated
---------------------

The model holds NUM_CTX contexts, FREE, LOADING, READY, DECODING and DONE, with
the highest context reserved for the latency class while the reserve bit is
set. Each queue has a descriptor FIFO of eight that is kept full until the
queue's jobs run out, or, in closed-loop scenarios, one job at a time that is
submitted a set firmware turnaround after the previous job's status beat. The
rules modelled are these:

- Credit per issued slot. Every issued slot adds one to issued_since and is
  charged to its job's queue. A round is due when W > 0 and issued_since >=
  QUANTUM x W, gives every backlogged queue weight x QUANTUM slots and lowers
  issued_since by QUANTUM x W. At most one round is granted a cycle.
- Limits and grace. A deficit above CREDIT_LIMIT is cut to it (forfeited), a
  charge that would take a deficit below -DEBT_LIMIT is forgiven, and a queue
  idle for SHARE_GRACE cycles has its deficit cleared. Grace is counted to the
  cycle, with no prescaler.
- Admission. Latency heads go first, in round-robin order after the latest
  latency admission, to the reserved context, or to a shared one while no bulk
  head waits. With the reserve cleared a latency head may also take a shared
  context while no context holds a latency job. Bulk admissions take the first
  non-empty tier of overdue, entitled, displaced (or waiting at
  +CREDIT_LIMIT) and key. A queue is overdue once 64 bulk admissions of other
  queues have passed it over while it had a head waiting. Its count restarts
  at its own admission and whenever it has no head. The overdue tier goes in
  round-robin order after the latest bulk admission. The entitled, displaced
  and key tiers go by the key (D - J x (N + 1)) / weight, with queues that
  hold no context ahead of those that hold one in the key tier, and
  round-robin after the latest admitted queue on equal keys. One admission is
  made at most every three cycles, so each admission sees the N of the one
  before. This is the displaced-key order of ``--admit-order``, and Table 5
  lists the others. The keyed order of Table 3 (``--admit-order keyed``) ranks
  the latency heads and every bulk tier by the key, has no overdue tier, and
  admits no latency job to a shared context while a bulk head waits.
- Pass pick. Priority, then the larger pick key (deficit saturated to 16 bits,
  or deficit per unit of weight), then round-robin after the context of the
  latest pass start. A context that has just run can start again only after
  the self-loop turnaround of 14 + H cycles. It holds the pipeline idle for that
  time (a held pass) while Table 19 of the interface specification allows it,
  and only when its code has S >= 9 x (14 + H).
- Token bucket. The level gains BUCKET_RATE / 256 slots a cycle up to
  BUCKET_DEPTH, starts full, and loses one slot for every latency-class slot. A
  latency job that starts pass 0 with priority keeps it to its end and may take
  the level down to -(iter_cap + 1) x S.
- Occupancy. A context is occupied from the start of its first pass to its
  final decision, and it is free again only after its status beat has left.

The timing of a job outside its passes is given in Table 1. The sense and output
streams move one 256-bit beat a cycle each, in segments of up to 16 beats
shared in turn between the loads or packets in progress, with the latency
class first at segment boundaries. Records of one queue leave in order.

.. table:: Table 1. Job timing in the model

   ==========================================  ==========================================
   Step                                        Cycles
   ==========================================  ==========================================
   Admission to first sense beat               12
   Load                                        1 beat a cycle, 144 beats a plane (r889),
                                               one plane for a hard job, 1 + soft planes
                                               for a soft job
   Last beat to READY                          2
   Pass                                        S (144 for r889)
   Last issue of a pass to its decision        13 + H
   Last issue to the next pass of the context  14 + H
   Decision to first output beat               2
   Output                                      128 data beats and 1 status beat when
                                               CORRECTED, the status beat alone otherwise
   Status beat to FREE                         1
   ==========================================  ==========================================

A job change on an idle block therefore takes about 305 cycles, from the final
decision to the first pass of the next job in the same context.

1.2 Job Lengths
---------------

The pass count of every job comes from the C++ reference decoder. Job j of a run
decodes frame j of the run seed with the library's channel and decoder, at the
scenario's code, RBER, sensing mode and iteration cap, with offset 1, v2c limit
15 and 5-bit messages. Hard jobs use the LLR table 4, 3, 2, 1, -4, -3, -2, -1
of the harness and the binary symmetric channel of the library, so their pass
counts follow the distribution that the harness draws. Soft jobs use the soft
read and table 1, 2, 4, 7, -1, -2, -4, -7 of the library. At r889, hard reads,
RBER 4e-3 and cap 20 the first 400 frames of each of seeds 7, 1 and 2 take
9.23 passes on average, with a standard deviation of 0.81 pass (7 to 12
passes), and every one is CORRECTED. At RBER 2.6e-2 and cap 60 every soft job
runs 61 passes and ends UNCORRECTABLE. The lengths
are kept per seed in a cache folder and only grow, so a run decodes only the
frames it has not seen.

1.3 What Is Left Out
--------------------

The model leaves out the items below. At the default build they move pass
starts by a few cycles, except chasing, which can start a latency job's pass 0
up to one load earlier.

- Bank S. Drain and restore are not modelled, and a pass of another context
  starts as soon as the pipeline is free. For the 144-slot default code the RTL
  switches contexts back to back, because a drain or restore of at most 85
  cycles completes within the outgoing pass. The 120-slot pass of the short
  scenario is still longer than a drain or restore.
- Register age. Deficits are compared as they stand in the same cycle, where
  the RTL's admission key can be up to NUM_QUEUES + 5 cycles old and the held
  comparison up to four cycles old.
- Chasing. No pass 0 starts before its load is complete, latency jobs
  included.
- Back-pressure, aborts, input errors, stray beats and reset. The sense source
  sends its segments in a fixed rotation where the harness draws them at
  random, and the output is never held.
- Record-only heads. Every descriptor is valid and every queue stays enabled,
  so no head completes without a load and the record-only tier of admission
  (interface specification, section 8.1) is never used.
- Snapshot jitter. Windows are exactly 20,000 cycles long.

2. Measurement
==============

Share is measured as section 8.4 of the interface specification defines it.
Windows of 20,000 cycles are placed back to back from cycle 0, at which every
queue is enabled and its FIFO filled. A queue is backlogged in a window when it
has a descriptor waiting in every cycle of it, and idle when it has no job
outstanding in any cycle. A window in which a queue in use is neither, or in
which fewer than two queues are backlogged, is not measured, and neither is a
final window that is short. The error of a backlogged queue is its share of the
window's charged slots divided by its weight share, minus one.

Two scenarios need a further rule:

- A closed-loop queue never has a second descriptor waiting, so it would never
  count as backlogged. It counts as backlogged while it has a job outstanding or
  a submission still due.
- A backlogged latency-class queue is left out of the share of the bulk queues
  and is checked instead against a bound on its slots in each measured window
  of BUCKET_RATE / 256 x 20,000 + BUCKET_DEPTH + (iter_cap + 1) x S, because
  the bucket starts full.

Each run also reports the issue rate over the cycles of each full window in
which two or more contexts are occupied, the held passes (counted as
PERF_HELD counts them), and for each queue its longest absence (cycles with a
head waiting and no context held), its longest wait (cycles from a head
reaching the front of its queue to its admission), the most bulk admissions of
other queues during one wait of a bulk head (passed over) and the jobs
completed.

3. Scenarios
============

Every scenario runs at the default build (Z = 256, four contexts unless stated)
on code r889 (144 slots, H = 0) with hard reads at RBER 4e-3 and cap 20 unless
Table 2 says otherwise. Jobs are submitted round robin over the queues that
still have jobs. ``qld_ref share --scenario NAME`` runs one of them, and every
option given with it replaces the scenario's own value. ``--scenario all`` runs
every scenario but the four wait scenarios, which ``--scenario waits`` runs.
Each wait scenario keeps one queue with few jobs beside queues that stay
backlogged, so it shows how long that queue waits for admission.

.. table:: Table 2. Scenarios of the model

   ==============  =====================  =======  ===============  ========================================
   Name            Weights                Reserve  Jobs a queue     Notes
   ==============  =====================  =======  ===============  ========================================
   two             3:1                    cleared  150, 50
   even            1:1                    cleared  96, 96
   four-open       4:2:1:1                cleared  128, 64, 32, 32
   binary-open     8:4:2:1                cleared  160, 80, 40, 20
   four            4:2:1:1, latency 1     set      128, 64, 32, 32  Latency queue idle, three bulk contexts
   binary          8:4:2:1, latency 1     set      160, 80, 40, 20  Latency queue idle, three bulk contexts
   team            8,8,4,4,1x12           cleared  25 each          Weight-8 and weight-4 queues judged
   binary-c3       8:4:2:1                set      160, 80, 40, 20  NUM_CTX 3, two bulk contexts, reported
   team-flat       4,4,4,4,1x12           cleared  25 each          Reported
   closed          3:1                    cleared  150, 50          One job in flight a queue, firmware
                                                                    turnaround 100 cycles
   short           4:2:1:1                cleared  128, 64, 32, 32  Pass of 120 slots, judged on issue rate
   soft            4:2:1:1, latency 1     set      24, 12, 6, 6     SOFT2, SOFT2, SOFT3, SOFT3 at RBER
                                                                    2.6e-2 and cap 60 (61 passes a job),
                                                                    reported
   latency-stream  4:2:1:1, latency 1     set      128, 64, 32, 32  Latency queue backlogged with 60 jobs,
                                                   and 60           BUCKET_RATE 32, BUCKET_DEPTH 4,096
   latency-open    3:1, latency 1         cleared  150, 50 and 60   NUM_CTX 2, latency queue backlogged,
                                                                    BUCKET_RATE 32, BUCKET_DEPTH 4,096
   latency-flat    4:4:4:1, latency 1     cleared  100, 100, 100,   Latency queue backlogged, BUCKET_RATE
                                                   40 and 60        32, BUCKET_DEPTH 4,096
   wait-bulk       1,8,8,8,8, latency 1   set      5, then 60 each  BUCKET_RATE 64, BUCKET_DEPTH 1,064,
                                                                    reported
   wait-limit      1,4,4,4                set      5, then 60 each  CREDIT_LIMIT 0 whatever the rules
                                                                    give, reported
   wait-latency    1,1, latency 1 and 8   set      60, 0, 5, 60     Queue 1 has no jobs, latency queues 2
                                                                    and 3, reported
   wait-open       1,1,1, latency 8       cleared  60 each, then 5  Reported
   ==============  =====================  =======  ===============  ========================================

No committed code has a pass of about 120 slots, so the short scenario takes
the pass counts of r889 and runs each pass for 120 slots (``--slots 120``). Its
code fails S >= 9 x (14 + H) = 126, so it has no held passes.

4. Rules Tried
==============

Each rule set was run on every scenario with frame seeds 7, 1 and 2. Table 3
gives, for each scenario, the worst error of its judged queues over the three
seeds: every queue, except the weight-8 and weight-4 queues of team and the
bulk queues of latency-stream. Rows 2 to 15 change one value of the rule set
as written (row 1), and rows 16 to 26 change the structure of the rules, as
described after the table. Every row uses the keyed admission order of
section 1.1. Each row is printed by ``make share-model`` with SHARE_RULES set
to ``--admit-order keyed`` and the options of its changes (for example
``SHARE_RULES='--admit-order keyed --quantum 4'`` for row 2), since an option
not given keeps the rule set as written. An asterisk marks a miss of the 10%
target. Every job completed in every run, and the issue rate with two or more
contexts occupied was at least 91.6% in every full window of every run.

.. table:: Table 3. Worst error per scenario and rule set, in percent

   ===  ====================================  ======  ======  ======  =======  ======  ======  ======  ======  ========  =======  ======  ======  ======
   #    Rule set                              two     even    four-   binary-  four    binary  team    closed  latency-  binary-  team-   soft    short
                                                              open    open                                     stream    c3       flat
   ===  ====================================  ======  ======  ======  =======  ======  ======  ======  ======  ========  =======  ======  ======  ======
   1    As written: QUANTUM 8, limits 1,280,  2.1     1.5     6.8     12.8*    52.7*   67.0*   86.7*   34.3*   85.9*     131.5    264.7   100.0   20.0
        grace 2,048, F4 2, J 1,024,
        no-context-first, deficit key,
        displaced at job end
   2    QUANTUM 4                             2.1     1.5     6.6     12.8*    52.7*   67.1*   73.7*   34.8*   85.9*     133.9    284.9   100.0   24.8
   3    QUANTUM 16                            2.1     1.5     7.5     12.8*    52.7*   66.9*   93.1*   35.7*   85.9*     129.5    286.3   100.0   20.0
   4    QUANTUM 64                            2.5     1.5     7.5     12.9*    52.7*   77.6*   73.4*   49.5*   87.8*     130.9    287.1   100.0   20.0
   5    Limits 640 both                       2.1     1.5     6.8     12.8*    35.6*   65.9*   106.5*  34.3*   39.6*     136.7    125.1   100.0   20.0
   6    Limits 2,560 both                     2.1     1.5     6.8     12.8*    52.7*   60.9*   100.0*  34.3*   100.0*    249.2    328.5   165.4   20.0
   7    Grace 512                             2.1     1.5     6.8     12.8*    52.7*   67.0*   86.7*   34.3*   85.9*     131.5    264.7   100.0   20.0
   8    Grace 8,192                           2.1     1.5     6.8     12.8*    52.7*   67.0*   86.7*   34.3*   85.9*     131.5    264.7   100.0   20.0
   9    F4 1                                  2.1     1.5     6.8     12.8*    52.7*   67.0*   107.7*  34.3*   85.9*     131.5    264.7   100.0   20.0
   10   F4 3                                  2.1     1.5     6.8     12.8*    52.7*   67.0*   86.7*   34.3*   85.9*     131.5    192.4   100.0   20.0
   11   F4 4                                  2.1     1.5     6.8     12.8*    28.1*   59.7*   86.7*   34.3*   38.5*     131.5    192.4   100.0   20.0
   12   J 512                                 2.1     1.5     6.8     12.8*    52.7*   67.0*   100.0*  34.3*   85.9*     128.7    212.8   100.0   20.0
   13   J 2,048                               2.1     1.5     6.8     12.8*    52.7*   67.3*   126.8*  34.3*   85.9*     105.0    127.8   100.0   20.0
   14   No-context-first off                  2.1     1.5     22.0*   23.4*    52.7*   67.3*   86.9*   34.3*   89.9*     131.5    264.7   100.0   13.5
   15   Pick key deficit per weight           2.1     1.5     6.2     12.6*    50.5*   86.7*   73.4*   34.3*   42.9*     131.6    136.7   100.0   22.4
   16   Grace credit                          2.1     1.5     6.8     12.8*    52.7*   67.3*   86.7*   7.7     85.9*     131.5    264.7   105.0   20.0
   17   Displaced when owed, grace credit     2.1     1.5     6.8     12.8*    52.9*   66.8*   56.0*   7.7     85.9*     100.0    151.6   105.0   20.0
   18   Rotating key, grace credit            2.1     1.5     6.8     12.8*    18.5*   108.8*  94.4*   7.7     29.4*     125.7    813.8   115.0   29.6
   19   Held passes only for entitled         2.1     1.5     6.8     12.8*    35.7*   68.2*   86.5*   7.7     85.9*     125.0    202.4   100.0   20.0
        queues, grace credit
   20   At-limit queues leave W, credit       2.1     1.5     6.8     12.8*    35.5*   72.2*   86.7*   7.7     48.7*     100.0    123.7   100.0   15.2
        limit 640, grace credit
   21   Chosen: credit limit 640, F4 4,       2.1     1.5     6.8     12.8*    29.8*   44.8*   34.5*   7.7     33.8*     91.6     165.2   100.0   20.0
        displaced when owed, grace credit
   22   Row 21 with the key per weight        2.1     1.5     6.2     12.6*    33.0*   65.7*   41.2*   7.7     43.8*     85.0     125.2   110.3   22.4
   23   Row 21 with the rotating key          2.1     1.5     6.8     12.8*    32.0*   78.0*   34.5*   7.7     63.7*     105.5    165.2   100.0   24.8
   24   Row 21 without grace credit           2.1     1.5     6.8     12.8*    30.0*   55.8*   34.5*   34.3*   33.8*     91.6     165.2   100.0   20.0
   25   Row 21 displaced at job end           2.1     1.5     6.8     12.8*    23.9*   70.3*   86.7*   7.7     45.7*     100.0    192.8   116.1   20.0
   26   Transfer, grace credit                2.1     1.5     32.9*   74.3*    48.9*   127.1*  159.7*  7.7     49.5*     304.1    715.9   105.1   34.4
   ===  ====================================  ======  ======  ======  =======  ======  ======  ======  ======  ========  =======  ======  ======  ======

The structural variants change the rule set as follows. Each has its own
option of ``qld_ref share``, given in parentheses.

- Grace credit (``--grace-credit on``). A queue within its grace time still
  counts in W and gains credit in every round, as if it were backlogged.
- Displaced when owed (``--displaced owed``). At a bulk admission, every other
  bulk queue with a head waiting, no context held and a positive deficit is
  marked displaced, in place of every such queue whose job has ended. Waiting
  at +CREDIT_LIMIT still counts as displaced.
- Rotating key (``--rotating-key max``). The pick key of a context whose queue
  is not entitled is raised by the largest deficit of the bulk queues that wait
  without a context.
- Held passes only for entitled queues (``--held-entitled on``), while
  backlogged bulk queues outnumber the bulk contexts.
- At-limit queues leave W (``--limit-leaves-w on``). A queue at +CREDIT_LIMIT
  is left out of W and gains nothing.
- Transfer (``--transfer on``). In every round the gains of the bulk queues
  that wait without a context are also shared out over the bulk queues that
  hold a context and are not entitled, so that the running queues stay
  zero-sum. Short waits at every job change then credit the other queues, and
  it is worse in every scenario with more than two queues.

5. Chosen Rules
===============

The rule set chosen is row 21 of Table 3 with the displaced-key admission
order of section 1.1, overdue at 64 pass-overs. Its values are given in
Table 4, with its four structural changes, all built in the RTL.

.. table:: Table 4. Chosen rules

   ====================  ===================================  ===========================================
   Item                  Chosen                               Change from the rule set as written
   ====================  ===================================  ===========================================
   QUANTUM               8                                    None
   CREDIT_LIMIT          640 slots                            Was 1,280
   DEBT_LIMIT            1,280 slots                          None
   SHARE_GRACE           2,048 cycles                         None
   F4                    4 (eligible when B x weight >= Wb)   Was 2
   Job term J            1,024 slots                          None
   No-context-first      On                                   None
   Pick key              Deficit in slots                     None
   Displaced             Waiting queue owed credit (deficit   Was a waiting queue whose job has ended
                         > 0) at another bulk admission
   Grace credit          A queue within SHARE_GRACE counts    New
                         in W and gains credit
   Admission order       Displaced-key: overdue tier at 64    Was keyed, every tier and the latency class
                         pass-overs, round-robin, latency     by key
                         heads round-robin, one latency job
                         beside bulk with the reserve
                         cleared, displaced tier by key
   ====================  ===================================  ===========================================

Grace credit and the displaced rule keep the credit identity, because
forfeits and forgiveness are counted as before and only the set of queues that
gain in a round changes. The admission order changes no credit. With F4 4 a
queue is eligible only when its weight is worth a whole bulk context, so at
4:2:1:1 on three bulk contexts only the weight-4 queue is entitled.

The admission order was chosen from the orders in Table 5, each run with the
other rules of Table 4. Displaced-rr orders the displaced tier round-robin,
limit-tier puts the queues waiting at +CREDIT_LIMIT in a tier of their own,
round-robin, ahead of the displaced tier, and a suffix gives the overdue
threshold. The team and team-flat columns give the worst error of the judged
queues (for team-flat, every queue) over seeds 7, 1 and 2. The wait-bulk
columns give the longest wait of its weight-1 queue 0 and the most times that
queue was passed over, over the same seeds. Every other scenario of
``--scenario all`` gives the same worst error under every order, except that
displaced-key-16 also raises binary-open to 22.6% and binary to 63.0%.

.. table:: Table 5. Admission orders tried (make share-model)

   ==================  ==============  =========  =======  =========  ===============  ==========
   ``--admit-order``   Displaced tier  Overdue    team     team-flat  wait-bulk,       Passed
                                       at                             wait (cycles)    over
   ==================  ==============  =========  =======  =========  ===============  ==========
   keyed               By key          Never      34.5%    165.2%     329,662          182
   displaced-rr-255    Round-robin     255        77.6%    124.4%     53,155           28
   displaced-key-255   By key          255        34.5%    165.2%     329,662          182
   limit-tier-255      By key          255        40.7%    124.1%     53,106           29
   limit-tier          By key          64         40.7%    124.1%     53,106           29
   displaced-key-32    By key          32         41.5%    165.2%     62,734           32
   displaced-key-16    By key          16         100.0%   133.0%     34,900           16
   displaced-key       By key          64         34.5%    165.2%     120,735          64
   ==================  ==============  =========  =======  =========  ===============  ==========

Each row is printed by ``make share-model SHARE_SCENARIOS=all`` and ``make
share-model SHARE_SCENARIOS=waits``, with ``SHARE_OPTIONS='--admit-order
ORDER'`` for every row but the last. Of the orders that leave every scenario
of ``--scenario all`` as the keyed order has it, displaced-key at 64 is the
only one whose overdue tier admits the weight-1 queue of wait-bulk before the
other queues run out of jobs. A round-robin displaced tier, an at-limit tier
or a threshold of 32 or less raises the error of the weight-8 and weight-4
queues of team, whose heads are passed over up to 45 times. The cost is a
longer wait in wait-bulk than under displaced-rr-255 or limit-tier.

The chosen order limits every wait by a count of admissions. A bulk head
whose queue has been passed over 64 times is overdue, and the overdue tier
goes ahead of every other bulk tier in round-robin order, so a bulk head is
admitted before its queue has been passed over 64 + NUM_QUEUES - 1 times. A
latency head is admitted after at most NUM_QUEUES - 1 latency admissions of
other queues. With the reserve set the reserved context alone provides them,
and with the reserve cleared the head takes the first free context once no
context holds a latency job. Bulk admissions go on while a bulk head waits,
because latency work then holds at most the reserved context, or one context
with the reserve cleared, and every job ends within iter_cap + 1 passes. The
interface specification (section 8.1) gives the bound of the RTL.

No scenario of Table 2 other than the wait scenarios brings a queue near the
overdue tier. In ``make share-model`` no head was passed over more than 45
times (a weight-1 queue of team). Table 6 gives the longest wait of the queue
with few jobs in each wait scenario under the keyed and the chosen order.
Under the keyed order that queue, in three of the four scenarios, is admitted
only once the other queues run out of jobs, so its wait grows with their work.
Under the chosen order the weight-1 queue of wait-bulk does not lead the
displaced tier by key while the weight-8 queues are backlogged, and it is
admitted from the overdue tier after exactly 64 pass-overs at every seed. In
wait-limit the weight-4 queues end their jobs below the credit limit, so the
weight-1 queue at the limit is displaced and admitted under either order.

.. table:: Table 6. Longest wait of the light queue in the wait scenarios, cycles

   ============  =====================  ============================  ============================
   Scenario      Queue                  Keyed order, seeds 7, 1, 2    Chosen order, seeds 7, 1, 2
   ============  =====================  ============================  ============================
   wait-bulk     0 (bulk, weight 1)     322,928, 329,662, 325,696     118,963, 120,735, 119,914
   wait-limit    0 (bulk, weight 1)     21,056, 18,225, 20,040        21,056, 18,225, 20,040
   wait-latency  2 (latency, weight 1)  107,618, 104,298, 106,539     4,906, 4,891, 4,919
   wait-open     3 (latency, weight 8)  237,918, 239,253, 236,072     2,373, 2,661, 2,661
   ============  =====================  ============================  ============================

The chosen figures come from ``make share-model SHARE_SCENARIOS=waits`` and
the keyed ones from the same command with ``SHARE_OPTIONS='--admit-order
keyed'``. Every job completed in every run. In the keyed runs the light queue
of wait-bulk was passed over up to 182 times, and with twice the jobs in every
other queue (``--queue-jobs 5,120,120,120,120,120``) its wait doubled to
649,720 cycles at seed 7.

6. Predicted Figures
====================

``make share-model`` runs every scenario with the chosen rules at seeds 7, 1
and 2 and prints, per scenario, each queue's worst error, longest absence,
longest wait, pass-overs and jobs completed, the slots forfeited and forgiven
and the issue rate of every window with two or more contexts occupied, then a
summary with the worst error, the worst issue rate, the held passes and
whether every job completed. SHARE_RULES, SHARE_SEEDS,
SHARE_SCENARIOS and SHARE_OPTIONS replace the rules, the seeds, the scenario
list and further options. From an empty cache it takes about 100 s (the
build and the decode of about 1,300 frames a seed on two threads), and about
4 s once the cache in the build folder holds them. Table 7 gives its figures,
with the error of the judged queues at each seed and the worst issue rate over
the three seeds.

.. table:: Table 7. Predicted figures with the chosen rules (make share-model)

   ==============  ====================  ===================  ======  ============  =====================
   Scenario        Judged queues         Worst error, seeds   Issue   Held passes,  Target
                                         7, 1, 2              rate    seed 7
   ==============  ====================  ===================  ======  ============  =====================
   two             Both                  2.1, 1.7, 2.1%       99.9%   0             Met
   even            Both                  1.5, 0.6, 0.8%       100%    0             Met
   four-open       All four              6.8, 4.8, 4.9%       98.9%   254           Met
   binary-open     All four              12.5, 12.7, 12.8%    98.1%   463           Missed (weight-1)
   four            All four              29.7, 29.4, 29.8%    97.7%   360           Missed (weight-1)
   binary          All four              19.5, 22.0, 44.8%    97.0%   628           Missed (weight-1)
   team            Weight 8 and 4        33.6, 34.5, 32.9%    97.3%   461           Missed
   binary-c3       All four, reported    43.1, 62.3, 91.6%    95.7%   764           Reported
   team-flat       All, reported         143.9, 125.2,        97.9%   320           Reported
                                         165.2%
   closed          Both                  6.9, 7.4, 7.7%       91.6%   1,071         Met
   short           Issue rate            20.0% share          100%    0             Met (issue), share
                                                                                    reported
   soft            All four, reported    100% (weight-1       97.7%   372           Reported
                                         queues idle in
                                         windows)
   latency-stream  Bulk queues           30.9, 33.8, 31.2%    96.1%   656           Missed. Latency slots
                                                                                    at most 7,632 a window
                                                                                    against 9,620
   latency-open    Bulk queues           27.7, 23.9, 29.4%    91.1%   1,573         Missed (weight-1)
   latency-flat    Bulk queues           33.0, 27.7, 47.3%    96.5%   867           Missed (weight-1)
   ==============  ====================  ===================  ======  ============  =====================

In team the weight-1 queues are off by up to 190.2%, as the arithmetic of
one pass being 26% of their window share leads one to expect. Their longest
absence is 58,323 cycles, against 7,573 for the weight-8 queues and 14,062 for
the weight-4 queues. A weight-1 queue of team is owed one job in about 48,000
cycles. No queue of team is entitled, so a weight-8 or weight-4 queue that
loses its context at a job end and is owed credit waits in the displaced tier,
where its key leads that of every weight-1 queue.

6.1 Why the Misses Remain
-------------------------

The model shows four causes, in order of their weight.

1. Turns on a rotating context. Where backlogged bulk queues outnumber the bulk
   contexts, the queues that are not entitled take whole jobs in turn. The
   waiting queue's credit is taken from every running queue alike, so the queue
   in turn runs at about its own weight share plus an equal part of the waiting
   queue's, not at the pair's share. Under the rules as written the waiting
   queue then bursts with up to seven held passes in a row when admitted, its
   turn lasts about 1,800 cycles and its partner's about 8,800, and the turns
   stay uneven (four, 52.7%). The chosen rules bring this to 29.8%, and the
   rotating key evens the turns (four, 18.5%) but gives the pair equal turns
   whatever their weights (binary, 108.8%).
2. Job length. Turns last a whole job, and a job is 9.2 passes with a standard
   deviation of 0.8 pass. A weight-1 queue of binary or binary-open is owed
   about 9.3 passes, one job, a window, so one pass more or less is 11% of its
   share.
3. Start-up. All deficits start at 0, and the first passes go round-robin
   among equal keys, so the weight-1 queue of binary-open gets its first pass
   about 1,000 cycles early and is 12.5% over in window 0, and -1.1% in most
   windows after it. In team the weight-1 queues reach a leading admission key
   only after about 40,000 cycles under the rules as written, and the heavy
   queues take every context until then.
4. Closed loop. A queue between its status and its next submission gains no
   credit under the rules as written, so the weight-1 queue's passes in that
   time are credited in full and the weight-3 queue cannot win them back.
   Grace credit removes that. Even then the weight-3 queue can take at most
   1,330 / (1,330 + 0.91 x (305 + T)) of the slots with a firmware turnaround of
   T cycles, which is below 72.5% (its limit for 10%) once T is above about 250
   cycles. With the chosen rules the model meets 10% up to a turnaround of about
   100 cycles, as Table 8 shows, because the weight-3 queue does not hold every
   pass while it runs.

.. table:: Table 8. Closed loop at 3:1 against the firmware turnaround, chosen rules

   ==========  =======================
   Turnaround  Worst error, seeds 7, 1
               and 2
   ==========  =======================
   0           4.5, 4.0, 5.2%
   100         6.9, 7.4, 7.7%
   200         21.1, 14.4, 13.3%
   300         16.3, 16.2, 14.5%
   500         44.8, 42.3, 41.3%
   ==========  =======================

The figures of Table 8 come from ``make share-model SHARE_SCENARIOS=closed
SHARE_OPTIONS='--closed-loop T'``.

The soft scenario misses by arithmetic. A turn-taking weight-1 queue needs
about 1.75 windows of waiting for each 61-pass job, so it is idle in whole
windows. The short scenario meets the issue target with no held passes, but its
share is 20% off, because without held passes the weight-4 queue holding one
context cannot take more than every other pass.

7. Model Against the RTL
========================

Table 9 sets the verdict of the model on each scenario (Table 7) beside those
of the RTL with the same rules. The RTL's figures are given in section 2 of
the known issues, for the default build over 32 frame seeds of make
target-share-NAME and for Z = 64 over 64 seeds of the CI test top-share-NAME.
The scenarios four and binary are target-share-four and target-share-binary
at the default build, and top-share-four-reserve and top-share-binary-reserve
at Z = 64. The RTL runs draw their frames from other seeds than the model,
and the model ran three seeds only.

.. table:: Table 9. Fair-share verdict per scenario, model and RTL

   ============================  ===============  =====================  =====================
   Scenario                      Model            RTL, default build     RTL, Z = 64
   ============================  ===============  =====================  =====================
   two                           Met              Met                    Met
   even                          Met              Met                    Met
   four-open                     Met              Missed on some seeds   Met
   binary-open                   Missed           Missed on some seeds   Missed on some seeds
   four                          Missed           Missed on every seed   Missed on some seeds
   binary                        Missed           Missed on every seed   Missed on every seed
   team (weight 8 and 4)         Missed           Missed on every seed   Missed on every seed
   binary-c3                     Reported         Reported (z64c3)       Reported
   team-flat                     Reported         Reported               Reported
   closed                        Met              Missed on some seeds   Missed on some seeds
   short                         Issue met,       Issue met, share       Issue met, share
                                 share reported   reported               reported
   soft                          Reported         Reported               Reported
   latency-stream (bulk queues)  Missed           Missed on some seeds   Missed on some seeds
   latency-open (bulk queues)    Missed           Not run                Missed on every seed
   latency-flat (bulk queues)    Missed           Not run                Not run
   ============================  ===============  =====================  =====================

The model and the RTL differ on the verdict in four-open and closed, and on
the size of the miss in four, binary and binary-open.

- four-open meets 10% in the model and at Z = 64, and misses at the default
  build on some seeds by two to three passes of a weight-1 queue, which is
  owed about 17 passes a window.
- closed meets 10% in the model at a firmware turnaround of 100 cycles (Table
  8) and misses on some seeds in the RTL at both builds. In those windows the
  weight-3 queue, with one job in flight, falls a few percent short of its
  share, and the weight-1 queue's error is three times that.
- In binary and binary-open the model's worst figure is less than half that
  of the default build, and in four it is lower by about a third. The model's
  three seeds of binary already range
  from 19.5% to 44.8%, so its worst figure covers far fewer cases than the
  RTL's 32. The model was not run on more seeds.
- latency-stream is not the same case in the two. The RTL scenario has bulk
  queues of 4:2:1 and a latency queue of weight 2 with a BUCKET_DEPTH of 288
  slots (144 in target-share-latency-shallow), where the model's has 4:2:1:1
  and a weight-1 latency queue with a BUCKET_DEPTH of 4,096. The model was not
  run on the RTL's case.
- short runs on three bulk contexts with the reserve set (code r867) in the
  RTL and on four in the model, so in the RTL two weight-1 queues take turns
  on one context.
- binary-c3 needs three contexts, so both RTL runs are on the z64c3 build (Z =
  64, three contexts), and its default-build column holds the run of make
  target-share-binary-c3.
- team-flat and soft are reported only, and their figures are set by the
  weight-1 queues, which miss by arithmetic in both.
