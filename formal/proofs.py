# Proofs run by formal/run.py, which starts the longest first by their times
# in dv/times.tsv, and those not timed yet in this order. A proof listed with
# known_issue is expected to end in a counterexample, which is reported and
# kept out of the count.

PROOFS = [
    # progress within a bound, with slot release
    dict(name="evb_slots_cover", sby="progress/evb_slots.sby", task="cover"),
    dict(name="evb_slots", sby="progress/evb_slots.sby", task="prove"),
    dict(name="evb_out_cover", sby="progress/evb_out.sby", task="cover"),
    dict(name="evb_out_bound", sby="progress/evb_out.sby", task="bound"),
    dict(name="evb_out_pop", sby="progress/evb_out.sby", task="pop"),
    dict(name="evb_out_length", sby="progress/evb_out.sby", task="length"),
    # seeds and candidate compaction of the cluster finder
    dict(name="clu_cand", sby="clu/clu_cand.sby", task="prove"),
    dict(name="clu_cand_cover", sby="clu/clu_cand.sby", task="cover"),
    # every L1A gives exactly one descriptor, in order
    dict(name="l1b_order", sby="order/l1b_order.sby", task="order"),
    dict(name="l1b_classes", sby="order/l1b_order.sby", task="classes"),
    dict(name="l1b_order_cover", sby="order/l1b_order.sby", task="cover"),
    dict(name="evb_queue", sby="order/evb_queue.sby", task="eight"),
    dict(name="evb_queue_cover", sby="order/evb_queue.sby", task="cover"),
    # exclusive ownership of the event slots
    dict(name="l1b_slots", sby="slots/l1b_slots.sby", task="prove"),
    dict(name="l1b_slots_cover", sby="slots/l1b_slots.sby", task="cover"),
    # a slot's flags are committed before its broadcast, over the timing unit and the latency buffer
    dict(name="l1b_flags_cover", sby="slots/l1b_flags.sby", task="cover"),
    dict(name="l1b_flags", sby="slots/l1b_flags.sby", task="prove"),
    dict(name="rin_slots", sby="slots/rin_slots.sby", task="prove"),
    dict(name="rin_slots_cover", sby="slots/rin_slots.sby", task="cover"),
    # local-DAQ buffer: fill, copies whole and in order, drops, port handshake
    dict(name="ldq", sby="ldq/ldq.sby", task="prove"),
    dict(name="ldq_cover", sby="ldq/ldq.sby", task="cover"),
    # block FIFOs
    dict(name="evb_fifo", sby="fifo/evb_fifo.sby", task="prove"),
    dict(name="evb_fifo_cover", sby="fifo/evb_fifo.sby", task="cover"),
    # calibration sequencer: one pending record, the test pulse and the counter pulses
    dict(name="cal_record", sby="cal/cal.sby", task="record"),
    dict(name="cal_pulse", sby="cal/cal.sby", task="pulse"),
    dict(name="cal_counters", sby="cal/cal.sby", task="counters"),
    dict(name="cal_cover", sby="cal/cal.sby", task="cover"),
    # throttle
    dict(name="throttle_hold", sby="throttle/throttle.sby", task="hold"),
    dict(name="throttle_cause", sby="throttle/throttle.sby", task="cause"),
    dict(name="throttle_cover", sby="throttle/throttle.sby", task="cover"),
]
