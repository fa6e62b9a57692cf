Event-slot protocol
===================

Every L1A produces exactly one fragment, in L1A order, carrying the event number that the L1A was given. Between the L1A and its fragment an event passes through the L1A FIFO and the slot ring of gt_l1b, the 32 readout inputs (gt_rin), the four block builders and the readout energy filter, and the output handler of gt_evb. This section states the rules that those units follow towards each other. The rules were model-checked in Murphi with rumur before the RTL of gt_rin and gt_evb was written. They are stated here as the models checked them, and the last part of this section lists what the models leave out. The models are in ``model/`` and are run by ``make -C model``.

Events and slots
----------------

An L1A first takes the next event number. It then becomes one of three kinds of event.

.. list-table::
   :header-rows: 1

   * - Condition when the L1A is applied
     - Kind
     - What it holds
   * - a slot is free and the throttle is below BUSY
     - normal
     - an L1A FIFO entry and the next slot of the ring
   * - no slot is free, or the throttle is BUSY or higher
     - empty
     - an L1A FIFO entry
   * - the L1A FIFO is full, or an earlier L1A was lost since the last resync
     - lost
     - a place in the newest run after every L1A FIFO entry, and the state is FULL until the next resync

A normal event broadcasts its slot index, event number and bunch to every gt_rin, which opens that slot. Slots are allocated and released in ring order. The filter decides events in ring order, one at a time, and its decisions enter a queue in event order that the output handler reads. The fill of the L1A FIFO that decides whether an L1A is lost is the fill at the start of the cycle, after any resync of that cycle and before the output handler's pop in the same cycle.

Packet matching
---------------

The front end sends one packet per L1A in order, including empty and lost events. A gt_rin compares the event number and bunch of each header with every slot that is open on its link. A slot is open on a link from its broadcast until the packet in it ends or the link closes it. A packet ends in the cycle of its trailer, of a header marker inside it, or of the error that closes its slot. A packet that ends with a good trailer waits for its channel decisions before its slot closes, and a packet that ends in error closes its slot at once and drops its decisions in flight (see `Channel decisions`_).

.. list-table::
   :header-rows: 1

   * - Input
     - State of the link
     - Outcome
   * - header matching the oldest open slot
     - idle
     - the slot is filled
   * - header matching a younger open slot
     - idle
     - every older open slot is closed as missing, then the younger slot is filled
   * - header matching no open slot (empty, lost, flushed or late event, or a corrupted number)
     - idle
     - the packet is discarded and counted
   * - any header
     - filling a slot
     - the packet ends with a length error, then the header is matched as above
   * - trailer with a good length and CRC
     - filling a slot
     - the packet ends, and the slot is closed good when its last decision retires
   * - trailer with a length or CRC error
     - filling a slot
     - the packet ends, and the slot is closed with an error when its last decision retires
   * - the rest of a packet that was discarded, dropped or ended by a timeout
     - idle
     - discarded
   * - other words outside a packet
     - idle
     - discarded and counted
   * - timeout of the oldest slot that is still open on some link
     - open or filling that slot
     - the slot is closed as timed out on each such link, and a link that was filling it drops the rest of the packet and the decisions in flight for the slot
   * - resync
     - any
     - the packet in progress and every decision in flight are dropped, and the rest of the packet is discarded

A header is matched only with open slots, so a slot whose packet has ended is neither filled again nor closed as missing, and a timeout leaves it alone on that link. A header and a timeout of the same slot in one cycle may be applied in either order, and both orders are correct.

Channel decisions
-----------------

Each channel of a packet enters the decision pipeline of its gt_rin with the slot index of the packet, and the decisions retire in channel order. A retiring decision writes the kept channel to the derandomizer and sets its bits in the masks of the slot. A slot therefore passes through the following states on each link.

.. list-table::
   :header-rows: 1

   * - Slot state on a link
     - Open for matching and timeout
     - Entered
     - Left
   * - open
     - yes
     - on the broadcast
     - on a match (filling), a younger match (missing) or a timeout
   * - filling
     - yes
     - on the match of a header
     - when the packet ends (ended after a good trailer with decisions in flight, closed at once otherwise), or on a timeout
   * - ended
     - no
     - when the packet ends with a good trailer and decisions in flight
     - closed good in the cycle its last decision retires
   * - closed
     - no
     - on a close
     - on the release

The rules of the decision pipeline are the following.

* A decision lands only in a slot that its link is filling or in which the packet has ended, and only for the packet that issued it.
* The slot of an ended packet closes in the cycle its last decision retires, at most 8 cycles after the trailer. A packet that ends with a length or CRC error, or with a header marker, closes its slot with the error at once and drops its decisions in flight, as a timeout does.
* A timeout or an error of a filling slot drops the decisions in flight for that slot in the same cycle, and a resync drops every decision in flight. Checking the slot state when a decision arrives is not enough, because the slot may have been released, broadcast again and matched by a new packet in between (counterexamples 7 and 8).
* A slot closed as missing never has a decision in flight, because its link never filled it.

The timeout and the resync drop their decisions at once, not when they arrive, so the protocol does not rely on a slot being broadcast again only after the decision pipeline has drained. Timing alone leaves almost no margin, because a decision can be in flight up to 8 cycles after a timeout at the start of a crossing, and the slot can be broadcast again at the start of the next crossing.

Building, filtering and release
-------------------------------

.. list-table::
   :header-rows: 1

   * - Unit
     - Rule
   * - builder
     - takes events in ring order and starts an event once its own links have closed the slot
   * - builder
     - publishes a block only after the filter has passed its event, so a rejected block is never visible
   * - builder
     - on a reject, rewinds the block it is writing or skips an event it has not started
   * - filter
     - decides an event only when all 32 links have closed its slot
   * - filter
     - passes an event with any link closed as missing, timed out or in error, and marks it incomplete
   * - filter
     - rejects only a complete event, only when the filter is enabled and the event is out of window
   * - slot table
     - releases the oldest slot when every builder has passed its event (published or dropped) and the filter has decided it

The slot table keeps its own event number and bunch for each slot and does not refer to the L1A FIFO. The release does not wait for the output handler. A normal fragment always leaves after its slot has been released, because it waits for every block, but a reject fragment can leave while the builders still hold the slot.

Output order
------------

The output handler follows the L1A order. For each event it sends one fragment, whose header carries the event number and type.

.. list-table::
   :header-rows: 1

   * - Next event
     - Fragment
     - Sent when
   * - normal, passed
     - normal, with the trigger, flag and four data blocks
     - the decision is passed and all four blocks are complete
   * - normal, rejected
     - reject, two beats
     - the decision is reject
   * - empty
     - empty, two beats
     - at once
   * - lost
     - lost, two beats
     - after the entry that carries its count
   * - pending at a resync
     - flushed, two beats
     - at once, ahead of every later event

The handler can start the next fragment in the cycle in which the trailer of the previous one is taken. A fragment belongs to its event from its header beat onwards.

Run queue
---------

Lost and flushed events have no L1A FIFO entry, so their event numbers are kept in a run queue. A run is a first event number and a count of consecutive L1As. Every pending L1A belongs to exactly one run, in L1A order, whether it holds an L1A FIFO entry or not. Keeping all pending L1As in runs means that a resync needs no search of the L1A FIFO.

.. list-table::
   :header-rows: 1

   * - Event
     - Run queue action
   * - L1A with no resync or event-counter reset since the previous L1A
     - the count of the newest run is incremented
   * - first L1A after reset, a resync or an event-counter reset that was not deferred, or an L1A that finds no L1A pending
     - a new run is started with this L1A
   * - resync
     - every run is marked flushed
   * - fragment selected by the output handler
     - one event is taken from the oldest run, whose first number becomes the selected fragment's number plus one
   * - new run needed while the queue is full, second run flushed
     - the two oldest runs are merged and marked renumbered, then the new run is started
   * - new run needed while the queue is full, second run not flushed
     - the L1A joins the newest run, which is marked renumbered

A run is held as its first event number, its count, a flushed bit and a renumbered bit. The first number is that of the run's next fragment. A fragment taken from an L1A FIFO entry sets it to the entry's own number plus one, and a lost or flushed fragment takes the first number as its own and increments it. Flushed runs always precede unflushed runs. An unflushed run gives, in order, the fragments of its L1A FIFO entries, followed by its lost fragments.

The run queue has 16 entries, and the throttle is FULL while it holds 16 runs. No depth is enough on its own, because repeated resyncs or event-counter resets while the output is held can start any number of runs (counterexamples 2 and 3). When the queue cannot take a new run, two runs are merged. A merge of the two oldest runs keeps the first number and count of the older one, adds the count of the younger one, and sets the renumbered bit. A join adds the L1A to the newest run and sets its renumbered bit. Either way exactly one fragment per L1A leaves in L1A order, but the merged run no longer knows where its event numbers restart. Normal, reject and empty fragments take their number from their L1A FIFO entry and stay exact. Lost and flushed fragments are numbered on from the fragment before them, so past the point of the merge their numbers are not their own.

Every fragment taken from a run whose renumbered bit is set carries status bit 9 in its header, and every merge or join counts in ``RUN_MERGES`` and raises ``IRQ_STATUS.RUN_MERGE``, so no merge goes unreported. The output handler reads the bit when it selects a fragment, once the header beat of the fragment before it has been presented, which under backpressure can be long before its own. A fragment whose own header beat, or that of the fragment before it, is first presented no later than 8 cycles after the merging L1A's strobe may therefore miss it. Its own number is exact in that case, because a merge only changes the numbers of the younger part. A merge needs 16 resyncs or event-counter resets, each followed by an L1A, while events from before the first of them are still pending.

Resync and event-counter reset
------------------------------

A resync clears the readout path and restarts the event numbers.

* Every pending event becomes part of a flushed run, the L1A FIFO, its lost counts and the decision queue are cleared, and the throttle returns to READY unless the run queue holds 16 runs.
* The builders abort, and the slots and block FIFOs are cleared.
* Each gt_rin drops the packet in progress.
* The next event number is 0.
* The fragment in transmission keeps its place. The beat that is presented stays unchanged until it is taken, as AXI4-Stream requires, and a trailer marked truncated follows it. A fragment whose trailer is already presented ends normally.

An event-counter reset sets the next event number to 0 and makes the next L1A start a new run. It changes nothing else. After a lost L1A it is deferred to the next resync, which zeroes the number anyway, so the lost L1As that follow it are numbered on from the ones before it and stay in the same run.

Within one cycle the following order applies.

.. list-table::
   :header-rows: 1

   * - Step
     - Action
   * - 1
     - resync
   * - 2
     - event-counter reset
   * - 3
     - the L1A FIFO fill seen by an L1A is sampled
   * - 4
     - output handshake
   * - 5
     - output handler selects the next fragment
   * - 6
     - L1A, which is event 0 after a resync or an event-counter reset in the same cycle
   * - 7
     - filter decision and block completion, which are dropped in a resync cycle

Packet words that arrive in a resync cycle are compared with the cleared slot table. A packet can never belong to an L1A of its own crossing, so the broadcast of that L1A is not compared with it.

Messages that must never arrive
-------------------------------

The model of the messages treats each of the following as an error, and none of them was reached.

.. list-table::
   :header-rows: 1

   * - Message
     - Receiver state in which it is an error
   * - slot broadcast
     - the derandomizer slot is not free, the link is still writing it, or a decision for it is in flight
   * - close from a gt_rin to its builder and the filter
     - the slot is free, already closed on that link, passed by the builder or decided, or a decision for it is in flight on that link
   * - close as missing
     - the packet in the slot is filling or has ended
   * - timeout of a slot on a link
     - the packet in the slot has ended
   * - channel decision landing
     - the slot is filling or ended on that link with the packet of another event
   * - decision
     - a link has not closed the slot, the event is already decided, or a builder has already passed it
   * - packet header
     - the matched slot is not open on that link
   * - block publish
     - the event is not passed, or the block FIFO is full
   * - builder pass
     - the event is undecided or already passed by that builder
   * - release
     - a link has not closed the slot, is writing it or has a decision for it in flight
   * - fragment header
     - no L1A is pending, the event number differs, or a block belongs to another event
   * - change of the presented beat
     - the beat has not been taken
   * - decision or block completion in the output model
     - no event waits for it

Models
------

The protocol is checked as two models, because one model of every unit did not finish in five minutes. ``model/event_protocol.m`` is the model of the messages between the slot ring, the readout inputs, the builders, the filter and the output handler. Each step of a unit is one atomic rule, and every interleaving is explored. ``model/event_output.m`` models the L1A FIFO, the decision queue, the run queue and the output handler cycle by cycle, with one rule per clock cycle chosen over every combination of fast command, tready and answer from the slot side.

In the message model the decision pipeline of each readout input is a queue with one entry per packet that has decisions in flight, oldest first. A channel of the filling packet adds an entry unless the newest entry is already that packet's, and the retirement of the oldest entry stands for the retirement of that packet's last decision in flight. Each entry also carries the event of its packet, which the design does not hold, so that a decision landing in the slot of another event is detected. The queue holds three entries, so a link can have decisions of three packets in flight.

The message model runs at two sizes from one source. ``event_protocol`` has 3 L1As in flight, and ``event_protocol_deep`` has 4, which the make target sets by changing the constant.

The two models meet at the decision queue and the block FIFOs. The message model proves that decisions arrive in event order, that blocks are published only for passed events and in event order, and that every normal event is eventually decided and has its blocks complete. The output model assumes exactly this of the slot side. Channel timing only delays the close of a slot on a link, so it does not change what the output model assumes, and the output model was not changed for it.

The output model runs at two sizes. ``event_output`` has several slots, L1A FIFO entries and L1As per run, and a run queue of 2. ``event_output_deep`` is the same source with the run queue of the design, 16 runs, which the make target produces by changing the constants. To stay within five minutes it has one slot, runs of one L1A and BUSY from the first L1A FIFO entry, so that at most one normal event waits, at the head of the FIFO.

.. list-table::
   :header-rows: 1

   * - Size
     - event_protocol
     - event_protocol_deep
     - event_output
     - event_output_deep
   * - links, each with its own builder
     - 2
     - 2
     - not modeled
     - not modeled
   * - slots
     - 3
     - 3
     - 3
     - 1
   * - L1A FIFO entries
     - not modeled
     - not modeled
     - 4, BUSY from 3
     - 16, BUSY from 1
   * - run queue entries
     - not modeled
     - not modeled
     - 2
     - 16
   * - L1As in flight
     - 3 with a packet or fragment outstanding
     - 4 with a packet or fragment outstanding
     - 6 without an accepted fragment header
     - 17 without an accepted fragment header
   * - packets with decisions in flight
     - 3 per link
     - 3 per link
     - not modeled
     - not modeled
   * - L1As between two resets of the event number
     - not modeled, events are matched by identity
     - not modeled, events are matched by identity
     - 3, and 2 more lost
     - 1, and 1 more lost

The properties checked are the following.

* Every L1A gives exactly one fragment, in order, and the pending L1As always equal the events held in the run queue and the fragment register.
* Every fragment carries its own L1A's event number, except a lost or flushed fragment marked renumbered. A fragment selected before a merge carries no mark and its own number.
* The unflushed runs hold exactly the L1A FIFO entries and the lost L1As, lost L1As occur only after a loss since the last resync, flushed runs precede unflushed ones, and every run but the oldest starts at event 0.
* A slot is owned by at most one event, a free slot is free in every derandomizer, and a link writes only the slot it fills.
* Every decision in flight belongs to a slot that its link is filling or in which the packet has ended, for the event of that slot, and the entries of a link are in event order. An ended slot always has a decision in flight.
* A slot whose packet has ended on a link is never matched, closed as missing or timed out on that link.
* Blocks wait in event order and only for passed events, and a normal fragment takes the blocks of its own event.
* The presented beat does not change under backpressure.
* Nothing deadlocks. In every state that has not drained, a drain step is possible without further fast commands: a packet, a timeout, a channel decision, a filter decision, a block or a fragment in the message model, and a cycle with a ready output and the slot side answering in the output model. In the output model every such cycle also lowers a measure of the outstanding work, so draining always ends. In the message model this follows from the rules and is not checked, because each drain step moves a front end, a link, a decision pipeline, the filter, a builder or the output handler forward and only an L1A, a resync or a channel of a filling packet moves one back.

Cover points show that the message model reaches all slots in use, a slot closed good on one link and bad on the other, two waiting blocks, a reject sent while its slot is held, a packet in progress into a younger slot, a packet filling while the previous one on its link waits for its decisions, two ended slots on one link, all three pipeline entries of a link in use, a timeout of a filling slot with decisions in flight, and a packet filling behind a slot that its link closed bad while an older packet of that link still decides. Both sizes of the message model reach every cover point. Both sizes of the output model reach lost, reject, flushed and truncated fragments, a lost fragment after the L1A FIFO has drained, flush runs of two resyncs, a lost L1A after an event-counter reset with the L1A FIFO full, a full run queue with every L1A FIFO entry in use, a merge of flushed runs, a join of the newest unflushed run, a renumbered empty fragment, and renumbered lost and flushed fragments whose numbers are not their own.

Results of ``make model`` on an 8-core machine that other jobs were loading to a load average of about 15:

.. list-table::
   :header-rows: 1

   * - Model
     - States
     - Rules fired
     - Run time
     - Result
   * - event_protocol
     - 275,850
     - 2,624,085
     - 49 s
     - no error, every cover point reached
   * - event_protocol_deep
     - 1,935,921
     - 19,979,082
     - 71 s
     - no error, every cover point reached
   * - event_output
     - 618,073
     - 9,006,886
     - 22 s
     - no error, every cover point reached
   * - event_output_deep
     - 347,598
     - 5,124,168
     - 33 s
     - no error, every cover point reached

The make target fails on any violation, on a cover point that is not reached and on a run longer than five minutes. At a load average of about 4, event_protocol takes 5 s and event_protocol_deep 47 s. A run of the message model with 4 slots and 4 L1As in flight explored 5,780,952 states in 422 s at a load average of about 20 with no violation, so that size is not kept. ``event_output_deep`` keeps runs of one L1A, because with runs of two L1As and an L1A FIFO of 2 an earlier version of it had not finished after 4 min at a load average of about 20.

What the models leave out
-------------------------

* The data. Samples, zero suppression, sums, CRC values and block contents are not modeled. A corrupted event number with a good CRC that matches a younger open slot closes the own slot as missing and fills the younger slot with the wrong data. The protocol stays in step, but the data error is not detected.
* The event number and bunch of a packet. The message model matches a packet on its event, assuming that no two events in flight share both event number and bunch. In the output model event numbers wrap one above the largest number that an L1A can take (6, and 3 at the deep size), so only the numbers of renumbered fragments ever wrap, as they do at ``2**24`` in the design.
* The kind of a bad close. Missing, timed-out, CRC and length errors behave the same in the protocol and are modeled as one bad state. Only the per-link status in the block header differs.
* The channels and the time of the decision pipeline. A packet has any number of channels, and only the retirement of its last decision in flight is a step, because earlier retirements change nothing in the protocol. The bound of 8 cycles is replaced by at most three packets per link with decisions in flight, so the first channel of a fourth packet waits until the oldest retires. This takes in the case of the design in which a packet is ended by a header marker a few words after its own header while the packet before it still decides, and also two ended packets on one link, which the design never holds at once. The top-level test ``readout_third_packet`` runs the design's case. The channel buffer, the settings that travel with the broadcast and the late mask are data and are not modeled.
* Builder timing. Abort and skip are the same step, a builder owns one link, blocks have no length, and a block FIFO never fills, so the stall at 1,024 beats is not modeled. A slot is released in the same step as its last pass or decision. A close reaches its builder and the filter in the step in which the link makes it, so the close path, and two closes of one link a few cycles apart, are not modeled.
* In the output model, the slot side is reduced to decisions and block completions in event order, and the slots in use are counted from undecided and unfinished passed events. The throttle is BUSY only from the L1A FIFO fill, and FULL from a loss or a full run queue. WARNING, the other occupancies and the hysteresis of the levels are not modeled. A fast command may arrive in any cycle, not only once per crossing, which includes every real timing. A normal fragment has one body beat.
* The ``RUN_MERGES`` counter and its interrupt, and the window of 8 cycles in which a fragment may or may not carry the mark. The model reads the mark when it selects a fragment, before the L1A of the same cycle, and checks that a fragment without the mark carries its own number.
* The deep size leaves out runs of more than one L1A, more than one normal event in the L1A FIFO and more than one lost L1A after the first, which the smaller size covers with a run queue of 2.
* Orbit, BC0, out-of-sync and the latency buffer read.

Counterexamples
---------------

Each counterexample below is to be an RTL test. The stimulus is given at the model's sizes and is scaled to 8 slots, a 64-entry L1A FIFO and a 16-entry run queue for the RTL.

.. list-table::
   :header-rows: 1

   * - #
     - Stimulus
     - What failed
     - Rule change
   * - 1
     - One L1A with a free slot. Both links deliver good packets, the filter rejects, and the output is ready at once while the builders have not yet dropped the block.
     - The reject fragment left and its L1A FIFO entry was freed while the builders still held the slot, which the model had tied to that entry.
     - The slot table holds its own event number and bunch, and release depends only on the builders and the filter, never on the output handler.
   * - 2
     - With the run queue one deeper than the L1A FIFO (3 and 2), tready held low: L1A, then event-counter reset with L1A three times. The first pair fills the L1A FIFO, and the L1As of the last two pairs are lost.
     - The run queue overflowed. An L1A lost after an event-counter reset starts a run that holds no L1A FIFO entry, so runs are not bounded by L1A FIFO entries.
     - Full run queue forces FULL, and a further run merges two runs and marks them renumbered.
   * - 3
     - Same sizes, no event-counter reset: L1A, resync, L1A with one beat taken, then resync with L1A three times with tready held low.
     - The run queue overflowed with an almost empty L1A FIFO, because each resync frees the FIFO but keeps a flushed run.
     - As for counterexample 2.

Counterexample 2 was found while a lost L1A could still start a run after an event-counter reset. Now that the reset is deferred after a loss, the same overflow needs 16 event-counter resets, each followed by an L1A that takes an L1A FIFO entry, which the 64-entry FIFO of the design allows. With the rules stated above, neither size of the output model found a counterexample.

The counterexamples below were found by the message model for channel timing. Counterexamples 4 to 6 come from a run in which a slot stayed open until its last decision retired, and they reproduce the back-to-back failure that led to the ended state. Counterexamples 7 and 8 come from a run in which a timeout and a resync left their decisions in flight to be dropped on arrival. Each is to be a case of the top-level test ``readout_timing_cases``.

.. list-table::
   :header-rows: 1

   * - #
     - Stimulus in the model
     - What failed
     - Rule change
     - Test case
   * - 4
     - Two L1As with free slots. On one link, the header of the first event, one channel, then the header of the second event while that channel's decision is in flight.
     - The header marker ended the first packet, and the match of the second closed the first slot as missing.
     - A packet leaves the open set in the cycle it ends.
     - ``header_marker_in_flight``: a header marker right after a channel of packet k, starting packet k + 1. Slot k closes with a length error and is not counted in ``MISSING``, and k + 1 is whole.
   * - 5
     - Two L1As with free slots. On one link, the header of the first event, one channel, its trailer, and at once the header of the second event.
     - The first slot was closed as missing although its packet had ended.
     - As for counterexample 4.
     - ``back_to_back_late_last``: L1As 3 crossings apart with packets back to back on every link and an out-of-time channel last in each packet. Nothing is counted in ``MISSING`` and every fragment is whole.
   * - 6
     - Three L1As with free slots. Link 0 takes the header of the first event and one channel, then the header of the second, while link 1 has not sent the first. The first slot then times out.
     - The timeout closed the ended packet of link 0 as timed out.
     - A timeout leaves a slot alone on a link where its packet has ended.
     - ``timeout_after_end``: the slot's timeout in the cycle after its trailer on one link, and after a header marker on another, with decisions in flight and a third link silent. Only the silent link is counted in ``TIMEOUT``, and the other two close normally and with a length error.
   * - 7
     - Slot 0 is filling on link 0 with a decision in flight when it times out. The event is passed, released and sent, two more L1As bring the ring back to slot 0, and link 0 matches a packet in slot 0 before the decision retires.
     - The decision of the timed-out packet landed in slot 0 under the new packet.
     - A timeout drops the decisions in flight for its slot in the same cycle.
     - ``timeout_mid_packet_reuse``: a slot times out in mid-packet with a channel in the decision pipeline, is opened again as early as the ring allows and is matched at once. The new event holds none of the timed-out packet's channels.
   * - 8
     - One L1A, then on link 0 its header and one channel, then a resync, two L1As and on link 0 a packet that matches the second of them.
     - Slot 0, opened again after the resync, was closed as missing while the decision from before the resync still counted against it.
     - A resync drops every decision in flight.
     - ``resync_in_flight``: a resync with a channel in the decision pipeline, an L1A in the resync crossing and the packet of event 0 at once. Event 0 is whole and holds no channel of the dropped packet.

With the rules stated above, the message model found no counterexample.

Each of the following rules was removed from a model once, and the model then failed with the stated property. These sequences are RTL tests of the rules. The top-level test ``readout_runs`` runs the join and merge sequences at the sizes of the design, with sixteen event-counter resets and then four resyncs, each followed by an L1A, while tready is held low. It also runs the lost-L1A rules, with the L1A FIFO drained while FULL and event-counter resets that wait for the resync.

.. list-table::
   :header-rows: 1

   * - Rule removed
     - Stimulus
     - What failed
   * - a timeout ends the packet in progress on its slot
     - two L1As with free slots, a header on one link for the first, then a timeout of that slot before the trailer
     - a link writes only the slot it fills
   * - a resync drops the packet in progress
     - two L1As with free slots, a header on one link, then a resync
     - a link writes only the slot it fills
   * - a header matches only an open slot
     - two L1As with free slots, then on one link a first packet carrying the second event's number followed by the real packet of the second event
     - packet written into a slot that is not open on its link
   * - a resync keeps the presented beat
     - one L1A with a free slot, rejected by the filter, then a resync while the header of its reject fragment is presented and tready is low
     - beat changed under backpressure
   * - an event-counter reset ends the newest run
     - L1A, then event-counter reset with L1A, with tready low
     - the L1A FIFO and the run queue disagree on the event number
   * - a resync clears the lost L1As
     - the L1A FIFO filled with tready low, one more L1A lost, then a resync
     - the unflushed runs no longer cover the L1A FIFO and the lost L1As
   * - a join marks the newest run renumbered
     - with tready low, L1A, then event-counter reset with L1A until the run queue is full and once more, then the output released
     - the L1A FIFO and the run queue disagree on the event number
   * - a merge marks the merged run renumbered
     - with tready low, two L1As, event-counter reset with L1A until the run queue is full, one more L1A, then resync with L1A, then the output released
     - a flushed fragment carries another event number without the mark
   * - a reject fragment waits for no block
     - a rejected normal event at the head of the L1A FIFO with a ready output
     - the pending events did not drain
