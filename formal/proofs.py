# Proofs run by formal/run.py, the longest first so that two at a time end
# together. A proof listed with known_issue is expected to end in a
# counterexample, which is reported and kept out of the count.

PROOFS = [
    # throttle
    dict(name="throttle_hold", sby="throttle/throttle.sby", task="hold"),
    dict(name="throttle_cause", sby="throttle/throttle.sby", task="cause",
         known_issue="a resync strobe one or two cycles after the strobe of an L1A that is "
         "lost leaves the throttle FULL after the resync, so every later L1A is empty"),
    dict(name="throttle_cover", sby="throttle/throttle.sby", task="cover"),
]
