import sys
from pathlib import Path

import pytest

ROOT = Path(__file__).resolve().parents[2]
TESTS = Path(__file__).resolve().parent

for path in (TESTS, ROOT / "dv" / "tb", ROOT / "dv", ROOT / "dv" / "coverage"):
    if str(path) not in sys.path:
        sys.path.insert(0, str(path))

import coverage_build  # noqa: E402
import khb_runner  # noqa: E402

BUILD = coverage_build.build_root() / "top"

VARIANTS = {
    "default": {"TRIPLICATE": 1, "SCRUBBER": 1},
    "lite": {"TRIPLICATE": 0, "SCRUBBER": 0},
}

CASES = [
    ("top_smoke", "smoke"),
    ("top_smoke", "register_readback"),
    ("top_smoke", "port_errors"),
    ("top_timing", "trigger_every_phase"),
    ("top_timing", "records_before_close_latency_4"),
    ("top_timing", "records_before_close_latency_500"),
    ("top_timing", "latency_500_wraps"),
    ("top_reset", "reset_mid_traffic"),
    ("top_reset", "ports_at_ready_rise"),
    ("top_reset", "every_port_after_reset"),
    ("top_reset", "reset_after_take"),
    ("top_load", "trigger_bursts"),
    ("top_load", "all_columns_saturated"),
    ("top_load", "credits_withheld"),
    ("top_load", "trigger_queue_full"),
    ("top_load", "quota_change_pool_full"),
    ("top_load", "quota_change_exactly_full"),
    ("top_load", "release_meets_admission"),
    ("top_upsets", "slot_double_error"),
    ("top_upsets", "event_buffer_double_error"),
    ("top_review", "busy_crossing_before_slot"),
    ("top_review", "trigger_after_512"),
    ("top_review", "latency_raise_holds_trigger"),
    ("top_review", "descriptors_long_stall"),
    ("top_review", "dense_crossing_header"),
    ("top_targets", "isolation"),
    ("top_targets", "loss"),
    ("top_targets", "event_latency"),
    ("top_targets", "service_latency"),
    # upset target and double errors
    ("top_upset_target", "upset_target"),
    ("top_upset_target", "upset_target_lite"),
    ("top_upset_target", "double_errors"),
    # scrubber collisions
    ("top_scrub", "scrub_collisions"),
    # quarantine, rebuild and audit
    ("top_upsets", "idle_slot_double_error"),
    ("top_quarantine", "quarantine_rebuild"),
    ("top_quarantine", "two_banks_quarantined"),
    ("top_quarantine", "reset_during_rebuild"),
    ("top_quarantine", "audit_repairs_usage"),
    ("top_quarantine", "quarantine_until_reset"),
    ("top_quarantine", "shared_count_double_error"),
    ("top_quarantine", "shared_count_double_error_lite"),
    ("top_quarantine", "last_bank_in_service"),
    ("top_quarantine", "release_list_double_error"),
    ("top_quarantine", "audit_miscorrected_list_count"),
    ("top_quarantine", "free_list_register_double_error"),
    ("top_quarantine", "free_list_registers_same_cycle"),
    ("top_quarantine", "state_words_same_cycle"),
    ("top_quarantine", "audit_free_count_difference"),
    ("top_upsets", "prefetched_link_double_error"),
    # pointer copies
    ("top_pointers", "pointer_copies"),
    # admission accounting
    ("top_admission", "reserve_at_release"),
    ("top_admission", "usage_word_double_error"),
    ("top_admission", "usage_counter_double_error"),
    ("top_admission", "usage_counter_double_error_twin_intact"),
    # refusals next to columns that must lose nothing
    ("top_isolation", "refusals_threshold"),
    ("top_isolation", "refusals_pool"),
    ("top_isolation", "refusals_count_cap"),
    # requests that meet
    ("top_meet", "config_write_in_phase_7"),
    ("top_meet", "status_clear_meets_credit_error"),
    ("top_meet", "counter_cleared_while_counting"),
    ("top_meet", "credit_return_with_word"),
    ("top_meet", "readback_queue_full_value"),
    ("top_meet", "faults_in_relink_sweep"),
    ("top_meet", "last_bank_leaves_while_record_waits"),
    # read wait state next to writes, counts and resets
    ("top_apb", "reads_back_to_back"),
    ("top_apb", "counter_counts_in_first_access_cycle"),
    ("top_apb", "read_write_adjacent"),
    ("top_apb", "read_first_cycle_after_reset"),
    ("top_apb", "reset_in_read_wait_cycle"),
    ("top_apb", "readback_next_to_reads"),
    # copies that must end before the slot deadline while the output flows
    ("top_deadline", "dense_crossing_latency_500"),
    ("top_deadline", "dense_crossing_latency_496"),
    ("top_deadline", "dense_crossing_latency_492"),
    ("top_deadline", "latency_drop_under_load"),
    ("top_deadline", "latency_drop_single_records"),
    ("top_deadline", "deadline_stress"),
    ("top_deadline", "latency_drop_poisson"),
    ("top_deadline", "dense_walks_latency_480"),
    ("top_deadline", "catch_up_only_when_behind"),
    ("top_deadline", "one_bank_crossing_latency_480"),
    ("top_deadline", "dense_crossing_as_written_500"),
    ("top_deadline", "dense_crossing_as_written_496"),
    ("top_deadline", "dense_crossing_as_written_492"),
    ("top_deadline", "one_bank_crossing_as_written"),
    ("top_deadline", "event_stall_across_deadlines"),
    ("top_deadline", "slot_reused_while_held"),
    # held crossings next to upsets, quarantine, audit and reset
    ("top_hold", "hold_meets_quarantine"),
    ("top_hold", "reset_while_held"),
    ("top_hold", "held_slot_reuse_events"),
    ("top_hold", "kept_word_single_error"),
    ("top_hold", "kept_word_double_error"),
    ("top_hold", "audit_during_hold"),
    # randomized mixes on fixed seeds
    ("top_random", "random_sweep_amber"),
    ("top_random", "random_sweep_birch"),
    ("top_random", "random_sweep_cedar"),
    ("top_random", "random_upsets_amber"),
    ("top_random", "random_upsets_birch"),
    ("top_random", "random_upsets_dogwood"),
    ("top_random", "random_reset_amber"),
    ("top_random", "random_reset_birch"),
]

# cases that apply to one build only, with the reason
ONLY = {
    "scrub_collisions": (("default",), "the lite build places no scrubber, so no scrub correction meets anything"),
    "quarantine_rebuild": (("default",), "the lite build has no scrubber, so a quarantined bank is never rebuilt"),
    "two_banks_quarantined": (("default",), "the lite build has no scrubber, so a quarantined bank is never rebuilt"),
    "reset_during_rebuild": (("default",), "the lite build has no scrubber, so no rebuild runs"),
    "audit_miscorrected_list_count": (("default",), "the lite build has no scrubber, so no audit runs"),
    "audit_repairs_usage": (("default",), "the lite build has no scrubber, so no audit runs"),
    "audit_free_count_difference": (("default",), "the lite build has no scrubber, so no audit runs"),
    "quarantine_until_reset": (("lite",), "with the scrubber a quarantined bank is rebuilt"),
    "idle_slot_double_error": (("default",), "the lite build has no index walker to clear a slot that holds no crossing"),
    "upset_target": (("default",), "the target needs the scrubber and the pointer copies of the default build"),
    "upset_target_lite": (("lite",), "flips accumulate with no scrubber, in memories only"),
    "pointer_copies": (("default",), "the lite build has one copy of each triplicated register, so none is outvoted"),
    "shared_count_double_error": (("default",), "the lite build runs the same recount as shared_count_double_error_lite"),
    "shared_count_double_error_lite": (("lite",), "the default build runs the same recount as shared_count_double_error"),
    "hold_meets_quarantine": (("default",), "the lite build has no scrubber, so the quarantined bank is never rebuilt"),
    "audit_during_hold": (("default",), "the lite build has no audit to reload the usage counter"),
}

# cases that deposit upsets no decoder can see, run with the checks of the invariants they break turned off
UNDETECTED = {"audit_miscorrected_list_count", "audit_free_count_difference"}

# cases that deposit a double error in a usage counter, which the audit checker cannot see
USAGE_UPSETS = {"usage_counter_double_error", "usage_counter_double_error_twin_intact", "audit_during_hold"}

# expected failures by (variant or "*", testcase), the reason names the open case
KNOWN = {}


def settings(variant, testcase):
    plusargs = []
    if testcase in UNDETECTED:
        plusargs.append("+khb_undetected_upsets")
    if testcase in USAGE_UPSETS:
        plusargs.append("+khb_usage_upsets")
    extra_env = {
        "KHB_SCRUBBER": str(VARIANTS[variant]["SCRUBBER"]),
        "KHB_TRIPLICATE": str(VARIANTS[variant]["TRIPLICATE"]),
    }
    return (khb_runner.simulation_seed(f"{variant}/{testcase}"),
            plusargs + coverage_build.plusargs(f"top-{variant}-{testcase}"), extra_env)


# longest runs first so that the pool ends together
ORDER = ["loss", "isolation", "latency_500_wraps", "credits_withheld", "trigger_after_512"]


def rank(case):
    return ORDER.index(case[2]) if case[2] in ORDER else len(ORDER)


@pytest.fixture(scope="session")
def simulations(request):
    files = khb_runner.sources("khb.f", "khb_checkers.f")
    simulations = khb_runner.Simulations("khb_top", files, BUILD, VARIANTS, settings, tail_lines=60)
    return simulations.run_selected(request.session, "test_top", rank)


@pytest.mark.parametrize("variant,module,testcase", list(khb_runner.parameters(VARIANTS, CASES, KNOWN, only=ONLY)))
def test_top(simulations, variant, module, testcase):
    passed, message = simulations.results[(variant, module, testcase)]
    assert passed, message
