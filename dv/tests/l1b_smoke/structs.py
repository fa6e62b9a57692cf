"""Bit layouts of the packed structs at the latency-buffer ports, first field highest."""

from packing import Layout, array_pack

TOWERS = 32

TAG = [("tag_bc0", 1), ("tag_bunch", 12), ("tag_xing", 16)]
PRIM = Layout(*TAG, ("tower_error", 32), ("fine_grain", 32), ("cet", 256))
SUMS = Layout(*TAG, ("quadrant", 76), ("total", 21), ("above_min", 1), ("above_max", 1),
              ("in_window", 1))
SRFLAGS = Layout(*TAG, ("halo_missing", 8), ("tower_error", 32), ("class_code", 64),
                 ("flag", 64))
CANDS = Layout(*TAG, ("count", 4), ("cand", 128))
MET_SUMS = Layout(("enable", 1), ("error", 1), ("saturated_x", 1), ("saturated_y", 1),
                  ("ex", 24), ("ey", 24))
MET = Layout(*TAG, *MET_SUMS.fields)
READOUT_CFG = Layout(
    ("latency", 10), ("zs_mode", 2), ("zs_normal", 16), ("zs_minimal", 16),
    ("force_mask", 32 * 25), ("timeout", 8), ("filter_enable", 1), ("filter_min", 28),
    ("filter_max", 28), ("filter_pedestal", 16), ("filter_thr_loss", 16), ("time_cfg", 52),
    ("cal_zs_mode", 2),
)
TIME_CFG = Layout(("mode", 2), ("window_low", 8), ("window_high", 8), ("pedestal", 16),
                  ("amp_min", 18))
# channel-timing settings in force for every event of a run, as the broadcast must carry them
TIME_SETTINGS = TIME_CFG.pack(mode=2, window_low=48, window_high=80, pedestal=100, amp_min=60)
# the same settings as a calibration slot carries them, with channel timing off
TIME_SETTINGS_OFF = TIME_CFG.pack(mode=0, window_low=48, window_high=80, pedestal=100, amp_min=60)
INJECT = Layout(("target", 3), ("link", 5), ("bit_a", 7), ("bit_b", 7), ("word", 2))
BCAST = Layout(("slot", 3), ("event_number", 24), ("bunch", 12), ("flag", 64),
               ("zs_mode", 2), ("zs_normal", 16), ("zs_minimal", 16), ("time_cfg", 52),
               ("calibration", 1))
EVENTS = Layout(("ecc_single", 1), ("ecc_double", 1), ("stale", 1), ("empty_event", 1),
                ("lost_event", 1), ("run_merge", 1))

NORMAL, EMPTY, REJECTED, LOST, FLUSHED = range(5)
READY, WARNING, BUSY, FULL, OUT_OF_SYNC = range(5)
FORCED_FLAGS = array_pack([3] * TOWERS, 2)
