#!/usr/bin/env python3
# =============================================================================
# cover_summary.py : cover point hits summed over top-level runs
# =============================================================================
import sys

# Points that must be reported and hit even when no run prints them
REQUIRED = (
    "wgt_fmt1_load_pass",
    "wgt_fmt1_crc_fail",
    "wgt_fmt1_decode",
    "wgt_code8_applied",
    "wgt_code7_applied",
    "wgt_clamp_31",
    "tb_closed_pass",
    "tb_crc_fail_seen",
    "tb_incomplete_seen",
    "tb_abandon_seen",
    "tb_orphan_seen",
    "tb_context_3_used",
    "tb_single_crc16",
    "tb_crc_end_last_byte",
    "sb4_job",
    "sb4_odd_walk",
    "sb4_even_walk",
    "sb4_tie",
    "sb4_reject_format",
    "sb4_reject_levels",
    "sb4_restart",
    "sb4_flush",
    "sb4_pair",
    "sb4_write_error",
    "et_layer_stop_first_bg1",
    "et_layer_stop_first_bg2",
    "et_layer_stop_last_bg1",
    "et_layer_stop_last_bg2",
    "et_layer_stop_between_bg1",
    "et_layer_stop_between_bg2",
    "et_layer_stop_deferred",
    "et_layer_pair_split",
    "stored_decoded",
    "stored_sb4",
    "stored_skip",
    "stored_reject",
    "stored_read_error",
    "stored_drain",
    "stored_write_waits_read",
    "stored_passed_over",
    "stored_pair",
    "trace_decoded",
    "trace_not_decoded",
    "trace_invalid",
    "trace_no_data",
    "trace_length_error",
    "trace_deadline_skip",
    "trace_bank_invalid",
    "trace_no_buffer",
    "trace_error",
    "trace_layer_stop",
    "trace_pair",
    "trace_stored",
    "trace_after_fatal",
    "trace_queue_full",
    "counters_checked",
    "counters_cleared",
    "count_clear_record",
    "count_clear_busy",
)

# Bins of the cross-feature regression: the job cross, the status code with
# each event and the trace bins, less the bins that the specification rules
# out (Verification Plan, sections 18, 20.4 and 21.4)
XFEAT_CODES = ("decoded", "invalid", "no_data", "length_error", "deadline_skip", "bank_invalid",
               "no_buffer")
XFEAT_EVERY_CODE = XFEAT_CODES
XFEAT_EVENT_CODES = {
    "read_error": ("decoded", "deadline_skip", "bank_invalid", "no_buffer"),
    "write_error_data": ("decoded", "deadline_skip", "bank_invalid"),
    "write_error_header": ("decoded", "no_data", "length_error", "deadline_skip", "bank_invalid"),
    "nodata_timeout": ("invalid", "no_data"),
    "time_forward": XFEAT_EVERY_CODE,
    "time_backward": XFEAT_EVERY_CODE,
    "reload_idle_bank": XFEAT_EVERY_CODE,
    "reload_busy_bank": XFEAT_EVERY_CODE,
    "stray": XFEAT_EVERY_CODE,
    "trace_error_first": tuple(code for code in XFEAT_CODES if code != "invalid"),
    "trace_error_last": tuple(code for code in XFEAT_CODES if code != "invalid"),
}


def xfeat_job_bin_allowed(kind, paired, code):
    if paired == "pair":
        return code in ("decoded", "deadline_skip")
    if kind == "stream":
        return code != "no_buffer"
    return code not in ("no_data", "length_error")


def xfeat_bins():
    bins = []
    for code in XFEAT_CODES:
        for kind in ("stream", "stored"):
            for paired in ("alone", "pair"):
                if not xfeat_job_bin_allowed(kind, paired, code):
                    continue
                for image in (0, 1):
                    for marked in ("untb", "tb"):
                        for term in ("off", "iter", "layer"):
                            for storage in ("byte", "sb4"):
                                bins.append(f"xf_{kind}_{storage}_{term}_{paired}_{marked}_ofs{image}_{code}")
    for event, codes in XFEAT_EVENT_CODES.items():
        bins.extend(f"xfe_{event}_{code}" for code in codes)
    for kind in ("stream", "stored"):
        bins.extend(f"xft_{kind}_{code}" for code in XFEAT_CODES
                    if xfeat_job_bin_allowed(kind, "alone", code))
        bins.extend((f"xft_{kind}_unaligned", f"xft_{kind}_ignored_addr"))
    bins.extend(f"xft_alone_{side}" for side in ("lower", "upper", "full"))
    bins.extend(f"xft_pair_{side}" for side in ("lower", "upper"))
    bins.extend(("xft_pair_one_traced", "xft_pair_both_traced", "xft_shared_area"))
    return bins


def main(logs):
    totals = {}
    failed = False
    for log in logs:
        seen = False
        try:
            with open(log) as handle:
                for line in handle:
                    words = line.split()
                    if len(words) == 3 and words[0] == "COVER":
                        seen = True
                        totals[words[1]] = totals.get(words[1], 0) + int(words[2])
        except OSError:
            pass
        if not seen:
            print(f"{log}: no cover report")
            failed = True

    for name in REQUIRED + tuple(xfeat_bins()):
        totals.setdefault(name, 0)

    width = max((len(name) for name in totals), default=10)
    for name, hits in totals.items():
        print(f"{name:<{width}}  {hits:>6}{'  NOT HIT' if hits == 0 else ''}")
    missed = [name for name, hits in totals.items() if hits == 0]
    print(f"cover points: {len(totals) - len(missed)} of {len(totals)} hit")

    if missed or failed or not totals:
        print("TEST FAILED")
        return 1
    print("TEST PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
