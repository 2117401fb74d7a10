Queue models
============

The ordering rules of the channel queue are checked with two Murphi models in ``model/``:
``queue_msg.m`` states the rules as agents that exchange messages, and ``queue_pipe.m`` follows the queue's
entry and issue pipeline cycle by cycle with its tables. ``make model`` runs both with rumur, compiles the
generated C with ``-O2 -mcx16`` and runs each verifier on two threads with a limit of five minutes. It fails
if a model does not pass, if a verifier is cut off at the limit, or if a tool is missing. It is not part of
CI.

Both models use one chunk, so every entry matches every other. The chunk has two byte lanes. A full write
sets both lanes and is issued as WR, a partial write sets lane 0 only and is issued as MWR. Every write
carries its own value, and the device starts at zero. The reference order is the order in which entries
are entered into the channel queue, with a write ordered before a read that enters in the same cycle.

Checks
------

Both models check the same properties, except bus ownership, which only the message model checks. In the
pipeline model the scheduler's issue choice is masked while quiesce is requested or granted, so bus
ownership is assumed there rather than checked.

=================== ==========================================================================================
Property            Check
=================== ==========================================================================================
data                A read returns, per lane, the value of the latest write entered before it, or zero.
order               A write issues only when no older write to the chunk is unissued. At the end of a run the
                    device holds the value of the last write entered.
exactly once        Every read is answered once, every write is acknowledged once and issued once.
ownership           No read or write is issued, and no data transfer is in flight, while the sequencer owns
                    the bus. A write entry is not reused while a read entry or a forward copy refers to it.
deadlock            No reachable state is stuck (rumur's stuttering detection). A run that has completed every
                    transaction starts again, so only a hang is left without a way forward.
invariants          A read waits only on a live write entry. A forward source is a live write entry. At most
                    one live write per chunk takes new matches (the others are superseded).
=================== ==========================================================================================

Message model
-------------

Two ports, the queue, the scheduler, the data path and the sequencer exchange messages that are delivered
in any order. A receiver takes a message whatever its own state is, and a message that its state does not
expect is an error. A transaction has at most one message in flight, so the network is held as one
channel per transaction, one per write entry for its data transfer, a count of forward-done messages per
write entry and one channel for the quiesce handshake.

=============== ========================== =================================================================
Message         From, to                   Meaning
=============== ========================== =================================================================
``RD_REQ``      port, queue                read chunk, sent with a read-entry credit
``WR_BEAT``     port, queue                write chunk, sent with a write-entry credit; allocates an entry
``B_RESP``      queue, port                write entered into the write queue
``RD_CMD``      scheduler, port            read CAS issued; carries the device data at the issue
``FWD_CMD``     scheduler, data path       forward issued; the data path copies the buffer
``RD_DATA``     data path, port            forwarded read data
``WR_CMD``      scheduler, data path       WR or MWR issued; the data path sends the buffer to the PHY
``PEND_CLR``    data path, queue           write data has gone to the PHY
``FWD_DONE``    data path, queue           one forward copy from the entry is done
``Q_REQ``       sequencer, scheduler       quiesce request
``Q_GNT``       scheduler, sequencer       grant, once no data transfer is in flight
``Q_REL``       sequencer, scheduler       release
=============== ========================== =================================================================

A write is allocated by its beat and entered into the write queue by a later step, so reads can pass it in
between. The model has no cycles, so a read and a write that enter together appear as the write entering
first and the read right after it, which is one of the orders it explores. An issue and the queue update are
one step, as they are at one clock edge. The device applies commands in issue order. Each run contains one
quiesce, which may fall anywhere. Four transactions, two from each port, are sent into two read and two
write entries, and each is a read, a full write or a partial write.

The model keeps no state per port, so a transaction does not record its port, and the two ports' budgets
of two become one budget of four. Transactions, read entries and write entries are scalarsets, so rumur
stores one state for each class of states that differ only in their numbering. A lane value is either the
device's initial value or the number of the write that stored it. The order of live write entries is held
as an age (the number of live writes entered before the entry), not as a running count. A transaction that
is finished returns to one state whatever its kind. A new read or write takes the first free entry, which
keeps the symmetry because a free entry has no defined field other than its cleared flags.

Pipeline model
--------------

One rule is one clock cycle. Its choices are the read chunk granted (none or a port), the write beat
granted (none, or a port with full or partial strobes), the entry the scheduler issues (none or any entry
that is valid and not blocked), and the data-path event (none, a write whose data goes to the PHY, or a
forward copy that completes). The next state of every table is computed from the registered tables of the
cycle and the events of the cycle.

The model holds the read entries (valid, dependency bits on write entries, forward flag and source), the
write entries (allocated or live, issued, superseded, dependency bits on reads and on writes), the write
buffer data, the write-buffer pending state (write data outstanding, forward copies outstanding) and the
forward copies in flight. A write chunk has one beat, is allocated in its beat cycle and enters the write
queue in the next cycle. A write entry is freed when it has issued, its pending state is clear and no read
entry forwards from it, all as registered at the start of the cycle. Port 0 sends three transactions and
port 1 two, into two read and two write entries. As in the message model, write order is held as an age.
The pipeline model uses no scalarsets, because its rule picks entries and copy slots by number.

Only the three bypasses that the design states are in the model, each behind a constant:

==================== =====================================================================================
Constant             Bypass
==================== =====================================================================================
``SAME_CYCLE_ISSUE`` The hazard check of an entering read or write counts an issue of the same cycle as done.
``SAME_CYCLE_ENTRY`` A read sees a write that enters in the same cycle, and the write does not wait on it.
``FREE_GUARD``       A write entry is not freed in a cycle in which an entering read forwards from it.
==================== =====================================================================================

Faults
------

``make model`` also checks copies of the models with one fault each, and requires the verifier to stop at
the counterexample listed under Results. A copy runs on one thread, so that it stops at the same
counterexample on every run. The pipeline copies clear one bypass constant each. The message copies change
one line each, one for every property that the message model checks:

===================== ===================================================================================
Copy                  Fault
===================== ===================================================================================
``msg_early_grant``   The scheduler grants quiesce without waiting for the data transfers in flight.
``msg_drain_grant``   The scheduler grants quiesce only once the read queue is empty.
``msg_no_raw``        An entering read does not wait on the unissued partial write of its chunk.
``msg_no_waw``        An entering write does not wait on the older unissued write of its chunk.
``msg_no_free_guard`` A write entry is freed while a read entry still forwards from it.
===================== ===================================================================================

Results
-------

======================== ============================================================= ======= ====
Run                      Outcome                                                       States  Time
======================== ============================================================= ======= ====
``queue_msg``            no error                                                      212,185 9 s
``queue_pipe``           no error                                                      347,894 38 s
``msg_early_grant``      a transfer is in flight while the sequencer owns the bus      789     0 s
``msg_drain_grant``      deadlock, the stopped scheduler never empties the read queue  23,035  1 s
``msg_no_raw``           a read returns data older than the partial write before it    721     0 s
``msg_no_waw``           writes issue out of entry order                               791     0 s
``msg_no_free_guard``    a read forwards from a freed write entry                      2,505   0 s
``SAME_CYCLE_ISSUE`` off a read waits on a write that has issued and been freed (R2)   16,269  1 s
``SAME_CYCLE_ENTRY`` off a read returns data older than the write entered with it      367     0 s
``FREE_GUARD`` off       a read forwards from a freed write entry                      10,053  1 s
======================== ============================================================= ======= ====

The figures are from ``make model`` on a shared eight-core machine with a load average of about 90. The
whole target took two minutes, most of it spent compiling the generated verifiers.

Findings and decisions
----------------------

The three counterexamples confirm the fixes of review case R2. Without the same-cycle issue bypass, a
partial write issues in the cycle in which a read of its chunk enters. The read sets a dependency bit on
the write, misses the release that was broadcast in that cycle and waits for ever. Without the same-cycle
entry bypass, a read entering with a full write to its chunk is forwarded from the older write. Without
the free guard, a read forwards from a write entry that is freed in the same cycle, and the next write
beat takes the entry before the copy.

The following had to be decided while writing the models. The queue and the data path must keep each of
them.

* A read may be forwarded from a write that has not issued yet. The write entry then stays allocated until
  its own data has gone to the PHY and every forward copy from it is done.
* Several reads can be forwarded from one write entry before it is freed, more than there are read
  entries, because a read entry is freed at its issue. The write buffer must count outstanding forward
  copies per entry, not keep a single pending bit.
* The free check uses the forward references registered at the start of the cycle. Counting a forward that
  issues in the same cycle as gone frees the entry one cycle before its pending bit rises. A pipeline
  variant with that bypass returned data from a reused entry.
* A write waits on every unissued older read of its chunk (WAR), forwarded reads included. The message
  model also passes when forwarded reads are left out, because their data comes from the older write
  entry, so this dependency is safe but not required.
* The scheduler's picks are not part of the models. An issued entry must not be picked again in the next
  cycle, which the scheduler ensures by masking the command of the previous cycle.

Limits
------

The reductions leave out no behavior of the models, only their numbering. The message model does not
record which port sent a transaction, which entry holds it or the absolute order in which writes entered.
The pipeline model does not record an entry order for reads, which no rule used. No size was reduced, so
the sizes below are those at which the models were written. The heuristic symmetry reduction of rumur can
store more than one state of a class, which costs run time but loses no state. Before the reductions,
``make model`` found 9,535,999 states in the message model and 520,045 in the pipeline model, and on a
loaded machine the message model did not finish within the five-minute limit.

The models leave out:

* addresses other than the one chunk, rows, banks, ranks and all DRAM timing;
* the front end, reorder slots and the R and B channels beyond one response per transaction;
* the second beat of a write chunk (a write enters the cycle after its only beat);
* high-priority classes, promotion, reserved entries and the age cap;
* more than two read and two write entries, two forward copies in flight in the pipeline model, and more
  than five transactions (pipeline) or four (message model) per run;
* reset, and more than one quiesce per run of the message model (the pipeline model has at most one).

Directed tests
--------------

Each counterexample of a cleared bypass constant is a directed case of the top-level tests. The message
copies are faults put into the model to show that its checks can fail, not findings about the design, so
they have no directed case of their own.

================================ ======================================================================
Case                             Stimulus and expected result
================================ ======================================================================
same-cycle issue (R2)            Port 0 writes a partial chunk X (MWR). A read of X is accepted so that
                                 its chunk enters the queue in the cycle the MWR issues; the AR delay is
                                 swept over the cycles around the issue. The read completes and returns
                                 the partial write merged over the old data.
same-cycle entry                 A full write to X on port 0 and a read of X on port 1, timed so that the
                                 read chunk enters in the cycle after the last W beat of the write. The
                                 read returns the new data.
forward from a freed entry       A full write to X issues and its data goes out. A read of X enters as the
                                 write entry becomes free, while other ports write enough chunks to
                                 reuse every write entry. The read returns the data of the write to X.
several forwards from one entry  A full write to X is held unissued (write queue below its watermark) while
                                 three or more reads of X enter and are forwarded. All return the write's
                                 data, and the entry is reused only after the last copy.
================================ ======================================================================
