Model checking
==============

Two Murphi models check the parts of the bridge whose job is ordering and replay protection before their RTL is written. The ordering model follows messages through both flows of the bridge and the requests of the copy engine. The inbound model steps the inbound record pipeline one clock cycle at a time, with its tables and only the stalls and bypasses that the architecture states. Both are checked with Rumur (Debian package ``rumur``).

Running the models
------------------

You run both models with ``make model``, which calls ``dv/model/run.sh`` with an output folder (``build/model`` by default). ``MODELS`` selects the models to run (``MODELS=gva_ordering``), and ``MODEL_THREADS`` sets the number of threads of each verifier, which is every core by default. For each model the script generates the verifier, compiles it with ``gcc -O2 -mcx16``, runs it under a time limit of 600 s (``MODEL_TIME_LIMIT`` changes it) and keeps its log in the output folder. A model passes only when the verifier finishes and reports no error. A missing tool, a compile error, a time-out or a log without the verifier's verdict is a failure. The script prints a line per step and ends with a count of passed and failed models.

The verifiers are generated without Rumur's deadlock check, because the environment of each model can always idle. Deadlock and livelock are checked instead by a liveness property, which requires that from every reachable state a state with no work left can be reached.

.. list-table:: Results, measured by make model on an 8-core machine
   :header-rows: 1

   * - Model
     - States
     - Rules fired
     - Time
     - Result
   * - ``gva_ordering.m``
     - 2,359,974
     - 8,936,994
     - 90 s
     - no error
   * - ``gva_inbound.m``
     - 2,485,572
     - 21,376,955
     - 327 s
     - no error

The times were measured while other jobs loaded the machine. The ordering model was run alone with ``MODEL_THREADS=2`` beside a proof. Before the copy engine was added it had 1,343,361 states, and one ``make model`` run took 71 s for it, against 24 s on the idle machine, and the inbound verifier alone took 171 s in an earlier run under a lighter load. Before restores were added, the inbound model took 90 s for 2,632,820 states with five host TLPs per run on the idle machine, and on two cores the two runs took 33 s and 108 s. The inbound run has not been timed on an idle machine since restores were added, so whether it stays within five minutes there is expected from its state count but not measured.

Ordering model
--------------

The ordering model (``dv/model/gva_ordering.m``) contains both flows, the outbound flow from E RX to H TX and the inbound flow from H RX to E TX. Every posted TLP taken from an RX gets the next posted number of its flow. The outbound stage turns it into a plain write, a sealed record's last data TLP followed by its metadata write (same number, last flag on the metadata write), or a retire marker for a register write that rings a host doorbell. The inbound stage turns it into a plain write, a data piece of record 0 or 1, or one metadata TLP that covers both records. A record takes the number of the piece that completes it. When the metadata TLP completes both records, both releases carry its number and only the second has the last flag. A piece that completes nothing is retired at once by a marker. A plain write may be split at the egress max payload size into two pieces that share the number, with the last flag on the second.

Each side forwards one read through the NP ingress queue and a tag to the other side. The completer answers it, or the tag times out and the requester gets a Completer Abort, after which the late completion is dropped. The host reads doorbell status once, and that completion is stamped with the outbound posted number. Enclave doorbell writes raise interrupts on the host side. Either link can go down once at any point.

tx_order on each side sends posted TLPs and markers in number order, and admits a read, a completion or an interrupt only when every posted number below its stamp has been sent. A number counts as sent when its last-flagged TLP or marker has gone.

Each run of the environment makes at most five requests or link events in total, from at most two enclave posted TLPs, three host posted TLPs, one read per side, one register read and one link down per side. A metadata TLP that completes two records meets a read behind it after four events, so the fifth lets a split, a link down or a register read join that case.

The model checks that:

- a read, completion or interrupt leaving on a side never passes a posted TLP that was taken earlier on the flow toward that side (the observer tracks every TLP and marker by the posted TLP it came from, not by its number);
- posted entries reach tx_order in number order, which is the message every tx_order state expects;
- no posted TLP is delivered twice, and when all work has drained every posted TLP was delivered unless a link down dropped it;
- every forwarded read gets exactly one final completion, unless its own requester's link went down, and no second completion reaches a requester;
- every state can reach a state in which all queues, tags and completers are empty.

The ordering model leaves out the following:

- Credit counters. Every send can be delayed without limit by the scheduler, which covers withheld credits, also between the pieces of a split write. The liveness check assumes that credits are granted in the end.
- Tag reuse. With one read per side the generation bits of a reused tag are not exercised.
- Reads split into several sub-requests or answered by several completions, and sealed reads with their metadata groups.
- Tag failures and replays of inbound records, whose drop markers follow the same path as a release.
- Hold buffer limits, which the inbound model covers.
- Register writes from the host side, enclave register reads other than the copy engine's ``COPY_CONSUMER``, and a link that comes back up.
- Wrap of the posted numbers, which the small budget never reaches.

Copy engine
~~~~~~~~~~~

The copy engine sits on side E. In a run, the enclave posts one or two descriptors with one write of ``COPY_PRODUCER``. Each descriptor copies one record, by spill or by fill, and all of them use the same enclave memory and the same sealed record of the host, so that every descriptor collides with the ones before it.

A spill reads its record from enclave memory with a read that waits in tx_order(E) under the inbound posted number and the local stamp. Enclave memory answers the read when it leaves E TX. The engine then writes the record to the internal input of rx_parse(E), where it takes the next outbound posted number. The outbound stage seals it into a data TLP and a metadata write, or drops it while the host link is down, which gives the outcome ``OUTCOME_LINK_DOWN``. tx_order(H) reports the metadata write when it sends it, or when it retires it after a host link down has flushed it. A fill sends a sealed read to the host under the outbound posted number, and the engine writes the plaintext completion into tx_order(E) P as an engine write, which ends the record. A host link down answers a queued fill read with a Completer Abort.

Engine writes, which are fill records and status words, carry no posted number. tx_order(E) counts them as they enter P. Every read, completion and interrupt that reaches tx_order(E) records the count and leaves only after that many engine writes have been sent or flushed. A descriptor whose operation differs from the one before it starts only after every request of the earlier descriptors has ended. Descriptors retire in ring order: the status write enters tx_order(E) P, ``COPY_CONSUMER`` advances, and the last descriptor raises the engine interrupt. After an error the engine starts nothing new, writes the status of every started descriptor once its requests have ended, and stops with an interrupt. An enclave link down answers the queued spill reads with Completer Aborts, cancels every descriptor without a status write, and stops the engine once every request has ended. The enclave can read ``COPY_CONSUMER`` once, and the completion is stamped with the inbound posted number and the local stamp of the cycle of the read.

A run either uses the engine or the records, split writes, doorbells and host register reads of the rest of the model. The engine's program costs two of the five events, which leaves three for plain posted writes of either side, one read per side, the read of ``COPY_CONSUMER`` and a link down per side. With a program of one event an earlier version of the model had 7,403,104 states and took 323 s on two threads, which is past the limit of five minutes.

The model checks that:

- no read, completion or interrupt that leaves E TX passes an engine write that tx_order(E) took before it;
- a read of ``COPY_CONSUMER`` that shows a descriptor retired leaves E TX after the descriptor's status write;
- a spill read leaves E TX after the fill write of every earlier descriptor that wrote one, a fill write leaves E TX after the spill read of every earlier descriptor, and a spill write leaves H TX after the fill read of every earlier descriptor;
- a spill descriptor ends with success only after its metadata write has left H TX;
- every started descriptor gets exactly one status write, unless an enclave link down cancelled it, and it retires only after each of its requests has ended;
- each completion, outcome and metadata report that reaches the engine ends a request that the engine has open, and any other report is an error;
- every state can reach a state in which the engine is idle or stopped, besides the conditions of the whole model.

The engine part leaves out the following:

- Descriptor fetches and their format checks. A fetch takes the path of a spill read.
- More than one record per descriptor, more than two descriptors, ring wrap, writes of ``COPY_CONSUMER`` and ``COPY_ERROR_CLEAR``, and a restart after a stop.
- Refusals by rx_parse and xlate, outbound outcomes other than ``OUTCOME_SEALED`` and ``OUTCOME_LINK_DOWN``, tag failures of fill reads and read timeouts. Each of these ends a request with one report, as the modeled link-down answers do.
- The time between an answer and its completion at the engine. A completion with data is taken when its read leaves TX, and only Completer Aborts made by the read trackers wait for the engine.
- The caps on tags and walker entries, bus master enable, and the counters.
- An enclave link that comes back up (see rule 20).
- Descriptors posted while the engine is stopping or stopped, which are not fetched.

Inbound model
-------------

The inbound model (``dv/model/gva_inbound.m``) steps the inbound stage one cycle per rule. In a cycle the host can offer one TLP, and the enclave either grants or withholds one posted credit. The stages are processed from release back to ingress:

#. Release. A record that passed sends its plaintext when the enclave link is up and a credit is granted, and its buffer starts scrubbing. A record that failed scrubs at once.
#. Anti-replay. An operation reads the window in the cycle it enters, decides in the next and writes the window back in the third. A check or a mark restore enters only while neither the decide nor the write stage holds an operation, a held restore first, and no check enters during the post-reset sweep. A restore keeps the larger mark and merges the windows.
#. Verify. The verifier selects the key slot by the epoch in the queue entry and checks the record. A record that passes waits for the anti-replay pipeline and keeps its place in verify until its check has a result.
#. Verify queue. The oldest closed record starts verify.
#. Ingress. The offered TLP is matched against the open buffers. A miss allocates a free buffer. When no buffer is free and one is closed or scrubbing, the TLP stays on H RX, which holds back the posted credit. When every buffer is open, the TLP is dropped. A buffer whose record has both data and metadata is closed and enters the verify queue with its counter and epoch.
#. Scrub. One scrubbing buffer is zeroed and freed in a cycle without a buffer write.

Outside the cycle, the environment can time out an open buffer, write a key into a slot, roll over to the next slot, end the grace period, zeroize the context, take the enclave link down and up again, restore the anti-replay mark to 1 or 2, end the post-reset sweep, or reset the bridge. A restore can arrive in any cycle, also while a record is in verify or anti-replay. After a reset the anti-replay mark is restored before a key is loaded (see the rules below).

.. list-table:: Sizes of the inbound model
   :header-rows: 1

   * - Item
     - Model
     - Product
   * - contexts
     - 1
     - 16
   * - hold buffers
     - 2
     - 16
   * - record indices
     - 2
     - any
   * - pieces per record
     - one data piece and one metadata piece
     - up to four data pieces and metadata
   * - counters
     - 0 to 3
     - 64-bit
   * - anti-replay window
     - 3 (mark, mark minus 1, mark minus 2)
     - 64
   * - key epochs
     - modulo 2, two key slots
     - 32-bit, two key slots
   * - verify time
     - 1 cycle
     - about 20 cycles
   * - host TLPs per run
     - 4
     - any
   * - mark restores
     - values 1 and 2, counted as control events
     - any 64-bit value
   * - control events per run
     - 2
     - any

The window is scaled from 64 to 3 counters. A counter exactly 3 below the mark stands for the counter exactly 64 below it and must be refused. Verify takes one cycle, which is faster than the product, because a slow verifier never puts two records into anti-replay at once and would hide the hazard that the interlock guards. At the product's verify time of about 20 cycles per record the interlock never stalls.

The inbound model checks that:

- no plaintext leaves before its tag has passed, and the released buffer still holds the authenticated contents;
- a closed buffer takes no write and leaves the match set;
- a buffer is zero before it is allocated again;
- a counter is accepted at most once, a counter exactly one window below the mark is refused, and a counter is refused only when it was accepted before, lies one window or more below the mark, or was covered by a restored mark;
- a release uses the same key (slot and version) that its verify used;
- a check gives the outcome that applying every check and restore one at a time, in the order in which they entered the pipeline, gives, and the window equals that reference once the pipeline has drained;
- every state can reach a state with no closed or scrubbing buffer and no record in verify, anti-replay or release.

The inbound model leaves out the following:

- A second context, so zeroize of one context beside another context's records is not checked, and the anti-replay pipeline never holds two operations at once. Operations of different contexts that overlap in the pipeline are checked only by the unit testbench and its bound checker.
- A fifth host TLP. With restores added, five TLPs per run took the model past the five-minute limit, so a complete record followed by a rewrite of one of its pieces and a second complete record no longer fit in one run.
- Restores to the values 0 and 3.
- Records of several data pieces, so pieces that arrive out of order within a record are not checked. A repeated data piece before close is checked.
- Plain TLPs on the inbound path, and the ordering of releases against markers, which the ordering model covers.
- The timing of GHASH, AES and the release beats, and the buffer port priority other than scrub giving way to a write.
- Quarantine after repeated tag failures, and the hold timeout as a timer (it is an event that may fire at any time).

Rules for the specification
---------------------------

Writing the models required the following decisions. The interface specification states each of them, in its sections on ordering, on the sealed path and on the copy engine.

Ordering:

#. An interrupt raised by a register write is stamped with the posted number that follows the write's own number, so it leaves after the write's marker has retired.
#. A completion for a register read is stamped with the posted number of the flow toward the requester's side at the cycle the read is executed.
#. A read that reaches the tag allocator while its completer's link is down is answered once with a Completer Abort, stamped at that moment.
#. When a side's link goes down, posted TLPs queued toward it become retire markers that keep their number and last flag. Reads queued or outstanding toward it are answered once with a Completer Abort. Completions and interrupts queued toward it are discarded.
#. A completion whose tag is free or has another generation is dropped and counted. A completion whose requester's link is down is dropped.
#. The completion timeout of a read starts when the read is sent on TX, not when it is queued in tx_order.
#. An inbound data or metadata TLP that completes no record retires its number with a marker at once. When it completes records, their releases or drop markers carry its number, and only the last carries the last flag.
#. The pieces of a split posted write share the number. Only the final piece of the final TLP of a number carries the last flag.

Inbound records:

9. A hold buffer that is being scrubbed counts as closed for the ingress stall of design review R5. The inbound stage stops taking posted TLPs when no buffer is free and at least one is closed or scrubbing, and drops a new record's piece only when every buffer is open.
#. The verify queue holds one entry per hold buffer, so closing a record never waits for queue space.
#. A record under the previous epoch that reaches verify after the grace period has ended fails as a tag failure.
#. A counter equal to the mark is refused as already accepted, and a counter 64 or more below the mark is a replay.
#. Zeroize and enclave link down drop the records in the verify queue, in verify and waiting for release, and scrub their buffers. A record that is already in the anti-replay pipeline completes its window update and is then dropped, and its buffer is scrubbed at that point. The zeroize bound in the specification includes these three cycles.
#. A key write to a slot is refused and reported to the enclave while an inbound record that selected that slot is in verify, in anti-replay or waiting for release. This extends the existing refusal of writes to the active slot, or to the previous slot during grace.
#. After a bridge reset the anti-replay state is lost. Before the key manager loads a key into a context that was used before the reset, the enclave must restore the context's anti-replay mark with an enclave-only write that can only raise it. After the restore, every counter at or below the restored mark is refused. If the mark is not restored, only a key that was never used before the reset may be loaded.

Copy engine:

16. After an error the engine issues no new read, but the completion of a read already issued is still written: a spill record goes to rx_parse(E) and a fill record enters tx_order(E) P, also for the descriptors after the failing one, whose status is CANCELLED. Fill data that arrives while the enclave link is down is dropped, and its record counts as ended.
#. A metadata write of a spill record that a host link down flushed is reported as flushed when tx_order(H) retires it in number order.
#. A second engine interrupt raised while the first waits in svc(E) is merged into it and takes the newer stamp, as for the other sources. The model gives every request its own entry, which is the stricter case.
#. The stop interrupt and the interrupt of the last descriptor are one request.
#. ``COPY_CONSUMER`` advances once the status write has entered tx_order(E) P, not once it has left. An enclave link down that flushes a status write still queued in P therefore leaves ``COPY_CONSUMER`` past a descriptor whose status word, and for a fill its record too, never reached enclave memory. Software must read ``DONE`` in the status word of every descriptor behind ``COPY_CONSUMER`` after an enclave link down, and treat a descriptor with ``DONE`` clear as not done. The model has no link that comes back up and does not check this case.

The copy engine part passes with these rules and the rules of the engine's interfaces, so the model found no fault in them. The case of rule 20 came up while the model was written, and the model does not check it.

Counterexamples
---------------

The first two counterexamples are faults of the plan, found with the plan's rules alone. The models in the repository carry rules 14 and 15 above, and pass.

.. list-table:: Counterexamples against the plan
   :header-rows: 1
   :widths: 20 45 35

   * - Case
     - Stimulus
     - Expected outcome
   * - Key slot reloaded after grace while a verified record waits for release
     - Load keys into both slots of a context. Withhold the enclave's posted credits. The host writes one authentic record and its metadata under the active epoch, and the record passes verify and anti-replay. Request rollover, let the grace period end, and write a new key into the old slot. Then grant credits.
     - The key write is refused and reported. The record is released with the plaintext of its original key. Without rule 14, keystream of the new key reaches the enclave.
   * - Replay after a bridge reset
     - The host writes an authentic record with counter 0, which is released. Reset the bridge, restore the context's anti-replay mark to 0, and have the key manager load the same key. The host writes the same record and metadata again.
     - The replay is dropped and the replay counter increments. Without the restore, the record is accepted a second time.

Each of the following counterexamples appears when one rule of the plan is taken out of a model. They show that the models detect the fault, and each gives a directed test for the top-level suite.

.. list-table:: Counterexamples with one plan rule removed
   :header-rows: 1
   :widths: 20 45 35

   * - Rule removed
     - Stimulus
     - Expected outcome
   * - A closed buffer leaves the match set (design review R1)
     - The host writes data piece and metadata of record 0, then rewrites the data piece with other ciphertext before the release.
     - The rewrite opens a new buffer. The released plaintext is the authenticated one, and the new buffer is reclaimed on hold timeout.
   * - Scrub before reuse
     - The host writes a data piece of record 0 and no metadata, so the hold timeout reclaims the buffer. The host then writes a new record, which takes the same buffer.
     - The buffer reads as zero before the new record's first write, and the new record's plaintext holds no byte of the old piece.
   * - Anti-replay interlock (design review R13)
     - Two complete records with the same counter close in consecutive cycles, and their verifies finish one cycle apart.
     - The first is released and the second is dropped as a replay.
   * - No operation enters while one of its context writes its entry (design review T2)
     - After reset, the enclave restores the mark to 2 and, while that restore is in the write stage, restores it to 1.
     - The mark stays 2 with every counter up to 2 seen. With the rule taken out, the second restore reads the window before the first has written it, the mark ends at 1, and the model reports that the window differs from its operations in order of entry. The unit testbench drives the same hazard between a restore and a check at every offset from three cycles before to three after the check.
   * - Last flag on a sealed record's metadata write (design review R6)
     - The enclave writes a one-TLP sealed record, then reads the record's metadata from the host.
     - The read leaves H TX after the metadata write.
   * - Last flag on only the second release of one metadata TLP (design review R6)
     - The host writes data pieces of two records, one metadata TLP for both, then reads from the enclave. Withhold enclave posted credits after the first release.
     - The read leaves E TX after both releases.
   * - Last flag on only the final piece of a split write (design review R8)
     - With the enclave's max payload size at 128 bytes, the host writes 256 bytes to a plain window and then reads. Withhold enclave posted credits after the first piece.
     - The read leaves E TX after the second piece.
   * - Completer Abort on link down
     - The enclave reads from the host, and the host link goes down before the completion returns.
     - The enclave gets exactly one Completer Abort for the read.
   * - Local stamp on register completions (design review V5)
     - The enclave posts one fill descriptor. Withhold enclave posted credits after the fill's read has returned, so that the fill write and then the status write wait in tx_order(E) P. The enclave reads ``COPY_CONSUMER``.
     - The completion, which shows ``COPY_CONSUMER`` advanced by one, leaves E TX after the fill write and the status write. Without the local stamp it leaves first, and the enclave finds the descriptor retired while ``DONE`` is still clear in its status word.
   * - Local stamp on interrupts (design review V5)
     - The enclave posts one fill descriptor with the interrupt flag, with ``IRQ_ENABLE`` set. Withhold enclave posted credits after the fill's read has returned.
     - The engine interrupt leaves E after the status write.
   * - Local stamp on forwarded reads (design review V5)
     - The enclave posts one fill descriptor. Withhold enclave posted credits after the fill's read has returned, then the host reads the enclave memory that the fill writes.
     - The host's read leaves E TX after the fill write and returns the filled record.
   * - Drain from spill to fill
     - The enclave posts a spill and then a fill of the same enclave memory. Withhold enclave non-posted credits, so that the spill's source read waits in tx_order(E), while the host answers reads at once.
     - The fill starts only after the spill's read completion has returned. The spilled record holds the old contents of the memory, which then holds the filled record. Without the drain the fill write leaves E TX before the spill read, and the spill seals the filled data.
   * - Drain from fill to spill, enclave memory
     - The enclave posts a fill and then a spill of the same enclave memory. Withhold enclave posted credits after the fill's read has returned.
     - The spill's source read leaves E TX after the fill write, and the spilled record holds the filled data.
   * - Drain from fill to spill, host record
     - The enclave posts a fill and then a spill of the same window offset. Withhold host non-posted credits, so that the fill read waits in tx_order(H).
     - The spill starts only after the fill read's completion has returned, and the fill writes the record's old plaintext. Without the drain the spill's sealed write reaches the host before the fill read, which then returns the new record.
   * - Spill done on the metadata report (design review V3)
     - The enclave posts one spill descriptor. Withhold host posted credits, so that the record's metadata write waits in tx_order(H) P, and take the host link down.
     - The status word has ``CAUSE`` ``LINK_DOWN`` and 0 records done, and the engine stops with ``CAUSE`` ``LINK_DOWN``. With credits granted instead, the status word shows success only after the metadata write has left H TX.
