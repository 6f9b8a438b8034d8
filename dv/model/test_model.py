import os
import sys

import pytest

sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.abspath(__file__))))

from model.khb_model import (  # noqa: E402
    ADDRESS_CORRECTED,
    ADDRESS_LATENCY,
    ADDRESS_QUOTA,
    ADDRESS_REFUSED,
    ADDRESS_LATE,
    ADDRESS_POINTER_DISAGREEMENTS,
    ADDRESS_STATUS,
    ADDRESS_THRESHOLD,
    ADDRESS_TRIGGERS_ACCEPTED,
    ADDRESS_TRIGGERS_LOST,
    ADDRESS_UNCORRECTABLE,
    ADDRESS_WINDOW,
    CHANNEL_EVENT,
    CHANNEL_SERVICE,
    Decision,
    IdleOutcome,
    KhbModel,
    Range,
    Time,
    TriggerOutcome,
    encode_header,
    encode_record,
    encode_service,
    encode_summary,
    SERVICE_READBACK,
)

TAKE_PHASES = (0, 1, 2, 3, 4, 7)


def record(region, stamp):
    return (region << 29) | (stamp & 0x1FF)


def fresh(latency=None):
    model = KhbModel()
    if latency is not None:
        assert model.apb_write(Time(0, 0), ADDRESS_LATENCY, latency) is False
    model.ready(Time(0, 0))
    return model


def take_slots(first_crossing):
    crossing = first_crossing
    while True:
        for phase in TAKE_PHASES:
            yield Time(crossing, phase)
        crossing += 1


def fill(model, column, count, first_crossing=1, stamp=None):
    """Takes ``count`` records of ``column``, each stamped with its own crossing."""
    decisions = []
    slots = take_slots(first_crossing)
    for index in range(count):
        time = next(slots)
        value = record(index & 0x7FF, time.crossing if stamp is None else stamp)
        model.send(time, column, value)
        decisions.append(model.take(time, column).decision)
    return decisions, time


def give_credits(model, time, count=4):
    for index in range(count):
        model.output_credit(Time(time.crossing, index), CHANNEL_EVENT)


def send_words(model, time, words):
    """Returns a credit and sends one event word every other cycle."""
    problems = []
    cycle = time.cycle
    for word in words:
        model.output_credit(cycle, CHANNEL_EVENT)
        problems += model.output_word(cycle + 1, CHANNEL_EVENT, word)
        cycle += 2
    return problems


# timebase

def test_trigger_pointer_reset_latency():
    model = KhbModel()
    assert model.trigger_pointer(0) == -1
    assert model.trigger_pointer(99) == -1
    assert model.trigger_pointer(100) == 0
    assert model.trigger_pointer(150) == 50


def test_latency_slews_up_and_down():
    model = fresh(latency=4)
    assert model.trigger_pointer(3) == -1
    assert model.trigger_pointer(4) == 0
    assert model.trigger_pointer(20) == 16

    model.apb_write(Time(20, 2), ADDRESS_LATENCY, 6)
    assert [model.trigger_pointer(n) for n in (21, 22, 23, 24)] == [16, 16, 17, 18]

    # a write in phase 7 comes into force one boundary later
    assert model.trigger_pointer(30) == 24
    model.apb_write(Time(30, 7), ADDRESS_LATENCY, 4)
    assert [model.trigger_pointer(n) for n in (31, 32, 33, 34, 35)] == [25, 27, 29, 30, 31]


def test_register_limits():
    model = KhbModel()
    assert model.apb_write(Time(0, 1), ADDRESS_LATENCY, 3) is True
    assert model.apb_write(Time(0, 2), ADDRESS_LATENCY, 501) is True
    assert model.apb_write(Time(0, 3), ADDRESS_WINDOW, 5) is True
    assert model.apb_write(Time(0, 4), ADDRESS_THRESHOLD, 8) is True
    assert model.apb_write(Time(0, 5), ADDRESS_QUOTA, 4097) is True
    assert model.apb_write(Time(0, 6), 0x000, 1) is True
    assert model.apb_read(Time(1, 0), 0x008) is None
    assert 100 in model.apb_read(Time(1, 0), ADDRESS_LATENCY)
    assert model.apb_write(Time(1, 1), ADDRESS_LATENCY, 500) is False
    assert 500 in model.apb_read(Time(1, 2), ADDRESS_LATENCY)
    assert model.trigger_pointer(1) == -1


# admission

@pytest.mark.parametrize(
    "threshold, admitted",
    [
        # held < free << (k-4) or held << (4-k) < free, single column, pool 3072
        (4, 1600),  # h < 3072 - h: h <= 1535
        (3, 1088),  # 2h < 3072 - h: h <= 1023
        (0, 245),  # 16h < 3072 - h: h <= 180
        (5, 2112),  # h < 2 (3072 - h): h <= 2047
        (7, 2795),  # h < 8 (3072 - h): h <= 2730
    ],
)
def test_threshold_single_column(threshold, admitted):
    model = fresh(latency=500)
    assert model.apb_write(Time(0, 1), ADDRESS_THRESHOLD, threshold) is False
    decisions, last = fill(model, 0, admitted + 3)
    assert decisions[:admitted] == [Decision.ADMIT] * admitted
    assert decisions[admitted:] == [Decision.REFUSE] * 3
    assert model.counter(ADDRESS_REFUSED, Time(last.crossing + 2, 0)).exact
    assert 3 in model.counter(ADDRESS_REFUSED, Time(last.crossing + 2, 0))


def test_threshold_two_columns():
    # column 0 holds 1000 shared entries; column 1 then needs h1 < 3072 - 1000 - h1: h1 <= 1035
    model = fresh(latency=500)
    decisions, last = fill(model, 0, 1064)
    assert decisions == [Decision.ADMIT] * 1064
    decisions, last = fill(model, 1, 64 + 1036 + 2, first_crossing=last.crossing + 1)
    assert decisions[:1100] == [Decision.ADMIT] * 1100
    assert decisions[1100:] == [Decision.REFUSE] * 2


def test_reserve_against_full_pool():
    model = fresh(latency=500)
    model.apb_write(Time(0, 1), ADDRESS_THRESHOLD, 7)
    model.bank_quarantined(Time(0, 2), 2)
    model.bank_quarantined(Time(0, 3), 3)
    # pool 1024: h < 8 (1024 - h) gives h <= 910, so 975 records
    decisions, last = fill(model, 0, 976)
    assert decisions[:975] == [Decision.ADMIT] * 975
    assert decisions[975] == Decision.REFUSE

    # pool 0: every shared entry is over capacity, and a reserve holds only while the 975 + k entries in
    # lists leave the last bank a free entry, so from the 50th record of column 1 it may be full
    model.bank_quarantined(Time(last.crossing + 1, 0), 1)
    decisions, last = fill(model, 1, 66, first_crossing=last.crossing + 2)
    assert decisions == [Decision.ADMIT] * 49 + [Decision.EITHER] * 17
    decisions, last = fill(model, 0, 1, first_crossing=last.crossing + 1)
    assert decisions == [Decision.REFUSE]


def test_quota_zero_and_small():
    model = fresh()
    model.send(Time(2, 3), 2, record(0, 2))
    assert model.take(Time(2, 4), 2).decision == Decision.ADMIT
    model.apb_write(Time(2, 6), ADDRESS_QUOTA + 4 * 2, 0)
    model.apb_write(Time(2, 6), ADDRESS_QUOTA + 4 * 3, 3)

    # a take in phase 7 is decided with the quota of the next crossing
    model.send(Time(2, 6), 2, record(1, 2))
    assert model.take(Time(2, 7), 2).decision == Decision.REFUSE
    model.send(Time(3, 0), 2, record(2, 3))
    assert model.take(Time(3, 1), 2).decision == Decision.REFUSE

    decisions = []
    for phase in (0, 1, 2, 3, 4):
        model.send(Time(4, phase), 3, record(phase, 4))
        decisions.append(model.take(Time(4, phase), 3).decision)
    assert decisions == [Decision.ADMIT] * 3 + [Decision.REFUSE] * 2
    assert model.counter(ADDRESS_REFUSED + 4 * 3, Time(6, 0)).low == 2
    refused = model.counter(ADDRESS_REFUSED + 4 * 2, Time(6, 0))
    assert (refused.low, refused.high) == (2, 2)


def test_quota_raised_at_a_boundary_leaves_the_edge_takes_open():
    model = fresh()
    model.apb_write(Time(0, 1), ADDRESS_QUOTA + 4 * 2, 1)
    model.send(Time(2, 3), 2, record(0, 2))
    assert model.take(Time(2, 4), 2).decision == Decision.ADMIT
    model.apb_write(Time(2, 5), ADDRESS_QUOTA + 4 * 2, 8)

    # judged at quota 1 in the cycle before, decided at quota 8
    decisions = []
    for time in (Time(2, 7), Time(3, 0), Time(3, 1)):
        model.send(time, 2, record(time.phase, time.crossing))
        decisions.append(model.take(time, 2).decision)
    assert decisions == [Decision.EITHER, Decision.EITHER, Decision.ADMIT]


def test_count_cap_and_event():
    model = fresh()
    model.apb_write(Time(0, 1), ADDRESS_WINDOW, 1)
    decisions, last = fill(model, 5, 65, first_crossing=5, stamp=5)
    assert decisions == [Decision.ADMIT] * 63 + [Decision.REFUSE] * 2
    assert last.crossing < 100

    # trigger pointer reaches crossing 5 in crossing 105
    result = model.trigger(Time(105, 2), 0x21)
    assert result.outcome is TriggerOutcome.ACCEPTED
    assert result.crossing == 5
    words = [encode_header(0x21, 5, 1), encode_summary(0x21, False, False, False, 63, 1 << 5)]
    words += [encode_record(False, 5, record(index, 5)) for index in range(63)]
    assert send_words(model, Time(106, 0), words) == []
    assert model.finish(Time(130, 0)) == []


def test_missing_truncation_bit_is_reported():
    model = fresh()
    fill(model, 5, 64, first_crossing=5, stamp=5)
    model.trigger(Time(105, 2), 0x21)
    words = [encode_header(0x21, 5, 1), encode_summary(0x21, False, False, False, 63, 0)]
    words += [encode_record(False, 5, record(index, 5)) for index in range(63)]
    problems = send_words(model, Time(106, 0), words)
    assert len(problems) == 1
    assert "truncation" in problems[0]


def test_late_records():
    model = fresh(latency=4)
    # crossing 10: trigger pointer 6, open crossings 7..10
    decisions = []
    for phase, stamp in zip((0, 1, 2, 3), (6, 7, 10, 11)):
        model.send(Time(10, phase), 0, record(phase, stamp))
        decisions.append(model.take(Time(10, phase), 0).decision)
    assert decisions == [Decision.LATE, Decision.ADMIT, Decision.ADMIT, Decision.LATE]
    assert 2 in model.counter(ADDRESS_LATE, Time(12, 0))


def test_counts_in_a_read_four_cycles_after_the_take():
    model = fresh(latency=4)
    model.apb_write(Time(0, 1), ADDRESS_QUOTA, 0)
    model.send(Time(10, 1), 0, record(1, 10))
    assert model.take(Time(10, 1), 0).decision == Decision.REFUSE
    model.send(Time(10, 2), 1, record(2, 3))
    assert model.take(Time(10, 2), 1).decision == Decision.LATE
    assert model.counter(ADDRESS_REFUSED, Time(10, 5)) == Range(1, 1)
    assert model.counter(ADDRESS_LATE + 4, Time(10, 5)) == Range(0, 1)
    assert model.counter(ADDRESS_LATE + 4, Time(10, 6)) == Range(1, 1)


def test_usage_returns_after_release():
    model = fresh(latency=4)
    model.apb_write(Time(0, 1), ADDRESS_QUOTA, 2)
    decisions = []
    for phase in (0, 1, 2):
        model.send(Time(10, phase), 0, record(phase, 10))
        decisions.append(model.take(Time(10, phase), 0).decision)
    assert decisions == [Decision.ADMIT, Decision.ADMIT, Decision.REFUSE]

    # crossing 10 is passed in crossing 15 and released in the settle cycle 125 (15, 5), the
    # expiry pointer moves at the end of 128, and a take in t sees group 0 when t + 2 >= 129
    decisions = []
    for time in (Time(15, 0), Time(15, 4), Time(15, 7), Time(16, 0), Time(16, 1)):
        model.send(time, 0, record(time.cycle, time.crossing))
        decisions.append(model.take(time, 0).decision)
    assert decisions == [Decision.REFUSE, Decision.REFUSE, Decision.ADMIT, Decision.ADMIT, Decision.REFUSE]


# triggers and windows

def test_overlapping_windows():
    model = fresh(latency=4)
    model.apb_write(Time(0, 2), ADDRESS_WINDOW, 2)
    # records of crossings 20, 21 and 22
    for crossing, column in ((20, 1), (21, 2), (22, 3)):
        model.send(Time(crossing, 0), column, record(column, crossing))
        assert model.take(Time(crossing, 0), column).decision == Decision.ADMIT

    # crossing 24: trigger pointer 20; crossing 25: pointer 21
    first = model.trigger(Time(24, 3), 0x10)
    second = model.trigger(Time(25, 7), 0x11)
    assert (first.outcome, first.crossing, first.window) == (TriggerOutcome.ACCEPTED, 20, 2)
    assert (second.outcome, second.crossing, second.window) == (TriggerOutcome.ACCEPTED, 21, 2)

    events = model.expected_events()
    assert [event.crossings for event in events] == [[20, 21], [21, 22]]
    assert events[0].records == [[(1, record(1, 20))], [(2, record(2, 21))]]
    assert events[1].records == [[(2, record(2, 21))], [(3, record(3, 22))]]

    words = [
        encode_header(0x10, 20, 2),
        encode_summary(0x10, False, False, False, 2, 0),
        encode_record(False, 1, record(1, 20)),
        encode_record(False, 2, record(2, 21)),
        encode_header(0x11, 21, 2),
        encode_summary(0x11, False, False, False, 2, 0),
        encode_record(False, 2, record(2, 21)),
        encode_record(False, 3, record(3, 22)),
    ]
    assert send_words(model, Time(28, 0), words) == []
    assert model.finish(Time(40, 0)) == []


def test_header_before_window_closes_is_reported():
    model = fresh(latency=4)
    model.apb_write(Time(0, 2), ADDRESS_WINDOW, 3)
    model.trigger(Time(24, 3), 0x10)
    give_credits(model, Time(25, 0))
    # crossing 22 closes in crossing 26
    problems = model.output_word(Time(25, 5), CHANNEL_EVENT, encode_header(0x10, 20, 3))
    assert any("closed" in problem for problem in problems)


def test_lost_triggers_and_flag():
    model = KhbModel()
    model.apb_write(Time(0, 0), ADDRESS_LATENCY, 4)
    assert model.trigger(Time(0, 3), 0x01).outcome is TriggerOutcome.LOST
    model.ready(Time(1, 0))
    assert model.trigger(Time(10, 1), 0x02).outcome is TriggerOutcome.ACCEPTED
    assert model.trigger(Time(10, 2), 0x03).outcome is TriggerOutcome.LOST
    assert model.trigger(Time(11, 0), 0x04).outcome is TriggerOutcome.ACCEPTED
    lost = model.counter(ADDRESS_TRIGGERS_LOST, Time(13, 0))
    accepted = model.counter(ADDRESS_TRIGGERS_ACCEPTED, Time(13, 0))
    assert (lost.low, lost.high, accepted.low, accepted.high) == (2, 2, 2, 2)

    give_credits(model, Time(13, 0))
    assert model.output_word(Time(14, 0), CHANNEL_EVENT, encode_header(0x02, 6, 1)) == []
    assert model.output_word(Time(14, 1), CHANNEL_EVENT, encode_summary(0x02, False, True, False, 0, 0)) == []
    assert model.output_word(Time(14, 2), CHANNEL_EVENT, encode_header(0x04, 7, 1)) == []
    problems = model.output_word(Time(14, 3), CHANNEL_EVENT, encode_summary(0x04, False, True, False, 0, 0))
    assert len(problems) == 1 and "lost-trigger" in problems[0]


def test_missing_lost_flag_is_reported():
    model = fresh(latency=4)
    model.trigger(Time(10, 1), 0x02)
    model.trigger(Time(10, 2), 0x03)
    give_credits(model, Time(12, 0))
    model.output_word(Time(13, 0), CHANNEL_EVENT, encode_header(0x02, 6, 1))
    problems = model.output_word(Time(13, 1), CHANNEL_EVENT, encode_summary(0x02, False, False, False, 0, 0))
    assert len(problems) == 1 and "misses" in problems[0]


def test_trigger_queue_full():
    model = fresh(latency=4)
    outcomes = [model.trigger(Time(10 + index, 1), index).outcome for index in range(33)]
    assert outcomes == [TriggerOutcome.ACCEPTED] * 32 + [TriggerOutcome.LOST]


def test_trigger_meets_the_last_word_of_a_full_queue():
    model = fresh(latency=4)
    outcomes = [model.trigger(Time(10 + index, 1), index).outcome for index in range(32)]
    assert outcomes == [TriggerOutcome.ACCEPTED] * 32
    for phase in range(2, 6):
        model.output_credit(Time(41, phase), CHANNEL_EVENT)
    assert model.output_word(Time(42, 0), CHANNEL_EVENT, encode_header(0, 6, 1)) == []

    # the summary, the last word of the oldest event, may have been handed over in the cycle before it is seen
    assert model.trigger(Time(42, 1), 32).outcome is TriggerOutcome.EITHER
    summary = encode_summary(0, False, False, False, 0, 0)
    assert model.output_word(Time(42, 1), CHANNEL_EVENT, summary) == []


def test_readback_reply():
    model = fresh()
    model.apb_write(Time(1, 0), ADDRESS_LATENCY, 321)
    assert model.apb_write(Time(1, 2), 0x020, ADDRESS_LATENCY) is False
    assert model.apb_write(Time(1, 3), 0x020, 0x00C) is True
    model.output_credit(Time(1, 4), CHANNEL_SERVICE)
    word = encode_service(SERVICE_READBACK, ADDRESS_LATENCY, 321)
    assert model.output_word(Time(1, 6), CHANNEL_SERVICE, word) == []
    assert model.outstanding() == ([], [])


def test_word_without_credit_is_reported():
    model = fresh()
    model.apb_write(Time(1, 2), 0x020, ADDRESS_LATENCY)
    problems = model.output_word(Time(1, 6), CHANNEL_SERVICE, encode_service(SERVICE_READBACK, ADDRESS_LATENCY, 100))
    assert any("credit" in problem for problem in problems)


def test_status_clear_just_after_a_protocol_error():
    model = fresh()
    model.send(Time(10, 3), 4, record(7, 10), with_credit=False)
    assert model.apb_read(Time(12, 0), ADDRESS_STATUS) == frozenset({0x03})

    # a clear one cycle after the error may come before the error reaches the bit
    model.apb_write(Time(12, 1), ADDRESS_STATUS, 0x2)
    model.send(Time(13, 0), 4, record(8, 13), with_credit=False)
    model.apb_write(Time(13, 1), ADDRESS_STATUS, 0x2)
    assert model.apb_read(Time(14, 0), ADDRESS_STATUS) == frozenset({0x01, 0x03})

    # a clear past the lag clears it for sure
    model.apb_write(Time(15, 0), ADDRESS_STATUS, 0x2)
    assert model.apb_read(Time(15, 2), ADDRESS_STATUS) == frozenset({0x01})


def test_credit_before_ready_is_ignored():
    model = KhbModel()
    model.output_credit(Time(0, 1), CHANNEL_SERVICE)
    model.ready(Time(1, 0))
    model.apb_write(Time(1, 1), 0x020, ADDRESS_LATENCY)
    problems = model.output_word(Time(1, 3), CHANNEL_SERVICE, encode_service(SERVICE_READBACK, ADDRESS_LATENCY, 100))
    assert any("credit" in problem for problem in problems)


def test_report_passes_merge():
    model = fresh()
    for phase in (1, 2, 3):
        assert model.apb_write(Time(1, phase), 0x024, 1) is False
    addresses = [0x11C] + [0x140 + 4 * index for index in range(12)] + [0x180 + 4 * index for index in range(12)]
    cycle = Time(2, 0).cycle
    for address in addresses * 2:
        model.output_credit(cycle, CHANNEL_SERVICE)
        assert model.output_word(cycle + 1, CHANNEL_SERVICE, encode_service(2, address, 0)) == []
        cycle += 2
    assert model.outstanding() == ([], [])
    assert model.finish(cycle) == []


def test_uncorrectable_counts_refuse_crossing():
    model = fresh()
    model.upset(Time(3, 0), "count", 10, [2, 7])
    decisions = []
    for phase in (0, 1):
        model.send(Time(10, phase), phase, record(phase, 10))
        decisions.append(model.take(Time(10, phase), phase).decision)
    model.send(Time(11, 2), 0, record(2, 11))
    decisions.append(model.take(Time(11, 2), 0).decision)
    assert decisions == [Decision.REFUSE, Decision.REFUSE, Decision.ADMIT]
    assert model.counter(0x180 + 4 * 8, Time(12, 0)).high > 0


def test_run_cap_of_window_four():
    model = fresh()
    model.apb_write(Time(0, 1), ADDRESS_WINDOW, 4)
    slots = take_slots(5)
    sent = {1: [], 2: []}
    for index in range(70):
        time = next(slots)
        column = 1 + index % 2
        value = record(index, 5)
        sent[column].append(value)
        model.send(time, column, value)
        assert model.take(time, column).decision == Decision.ADMIT

    # cap 256/4 = 64 records; six of column 2 are dropped
    assert model.trigger(Time(105, 2), 0x40).crossing == 5
    kept = [(1, value) for value in sent[1]] + [(2, value) for value in sent[2][:29]]
    words = [encode_header(0x40, 5, 4), encode_summary(0x40, False, False, False, 64, 1 << 2)]
    words += [encode_record(False, column, value) for column, value in kept]
    assert send_words(model, Time(109, 0), words) == []
    drops = model.counter(0x110, Time(130, 0))
    assert (drops.low, drops.high) == (6, 6)


def test_run_cap_drops_before_the_event():
    model = fresh()
    model.apb_write(Time(0, 1), ADDRESS_WINDOW, 4)
    slots = take_slots(5)
    sent = {1: [], 2: []}
    for index in range(70):
        time = next(slots)
        column = 1 + index % 2
        sent[column].append(record(index, 5))
        model.send(time, column, record(index, 5))
        model.take(time, column)
    model.trigger(Time(105, 2), 0x40)

    # the copy starts at the settle phase after the crossing closes and may count its drops before the event leaves
    assert model.counter(0x110, Time(105, 4)) == Range(0, 0)
    assert model.counter(0x110, Time(106, 0)) == Range(0, 6)

    # a clear during the copy may meet the drops, which are known only once the event is seen
    model.apb_write(Time(107, 0), 0x110, 0)
    kept = [(1, value) for value in sent[1]] + [(2, value) for value in sent[2][:29]]
    words = [encode_header(0x40, 5, 4), encode_summary(0x40, False, False, False, 64, 1 << 2)]
    words += [encode_record(False, column, value) for column, value in kept]
    assert send_words(model, Time(109, 0), words) == []
    assert model.counter(0x110, Time(240, 0)) == Range(0, 6)


def test_run_cap_exceeded_is_reported():
    model = fresh()
    model.apb_write(Time(0, 1), ADDRESS_WINDOW, 4)
    slots = take_slots(5)
    kept = []
    for index in range(70):
        time = next(slots)
        column = 1 + index % 2
        model.send(time, column, record(index, 5))
        model.take(time, column)
        kept.append((column, record(index, 5)))
    model.trigger(Time(105, 2), 0x40)
    words = [encode_header(0x40, 5, 4), encode_summary(0x40, False, False, False, 65, 1 << 2)]
    words += [encode_record(False, column, value) for column, value in kept[:65]]
    problems = send_words(model, Time(109, 0), words)
    assert any("above the cap" in problem for problem in problems)


def deadline_model():
    model = fresh(latency=500)
    for phase in (0, 1):
        model.send(Time(5, phase), 0, record(phase, 5))
        assert model.take(Time(5, phase), 0).decision == Decision.ADMIT
    assert model.trigger(Time(505, 1), 0x55).crossing == 5
    return model


def test_crossing_lost_is_reported():
    model = deadline_model()
    words = [encode_header(0x55, 5, 1), encode_summary(0x55, False, False, True, 0, 0xFFFF)]
    problems = send_words(model, Time(514, 0), words)
    assert any("crossing_lost" in problem for problem in problems)
    assert model.counter(0x114, Time(516, 0)) == Range(0, 0)


def test_copy_after_the_deadline_must_be_complete():
    # write - 5 >= 508 from crossing 513 on, where the crossing is held and its copy goes on
    model = deadline_model()
    words = [encode_header(0x55, 5, 1), encode_summary(0x55, False, False, False, 1, 1)]
    words.append(encode_record(False, 0, record(0, 5)))
    problems = send_words(model, Time(514, 0), words)
    assert any("missing from crossing 5" in problem for problem in problems)

    model = deadline_model()
    words = [encode_header(0x55, 5, 1), encode_summary(0x55, False, False, False, 2, 0)]
    words += [encode_record(False, 0, record(phase, 5)) for phase in (0, 1)]
    assert send_words(model, Time(600, 0), words) == []


def test_last_event_credit_with_the_output_flowing_is_reported():
    model = deadline_model()
    model.output_flows = True
    model.output_credit(Time(505, 2), CHANNEL_EVENT)
    model.output_credit(Time(505, 3), CHANNEL_EVENT)
    assert model.output_word(Time(505, 4), CHANNEL_EVENT, encode_header(0x55, 5, 1)) == []
    problems = model.output_word(Time(505, 5), CHANNEL_EVENT, encode_summary(0x55, False, False, False, 2, 0))
    assert any("last event credit" in problem for problem in problems)


def held_model():
    # column 0 has quota 1 and its record in crossing 10, which a trigger covers at latency 500. Crossing k is
    # passed in crossing k + 501 and released from its settle phase, so the expiry pointer moves at the end of
    # (k + 502, 0) up to crossing 9, and crossing 10 waits for its copy.
    model = KhbModel()
    model.monitor_expiry()
    model.apb_write(Time(0, 0), ADDRESS_LATENCY, 500)
    model.apb_write(Time(0, 1), ADDRESS_QUOTA, 1)
    model.ready(Time(0, 3))
    model.send(Time(10, 0), 0, record(0, 10))
    assert model.take(Time(10, 0), 0).decision == Decision.ADMIT
    for crossing in range(-1, 9):
        model.expiry_advanced(Time(crossing + 502, 0))
    assert model.trigger(Time(510, 2), 0x5A).crossing == 10
    model.expiry_advanced(Time(511, 0))
    return model


def backlog_moves():
    """Expiry moves of crossings 11 on after the hold of crossing 10 in (518, 0), four cycles apart until they
    reach the settle phases."""
    moves = {}
    start = Time(518, 0).cycle
    for crossing in range(11, 40):
        start = max(start + 4, Time(crossing + 501, 5).cycle)
        moves[crossing] = start + 3
    return moves


def test_hold_at_the_slot_deadline_is_due():
    # write - 10 >= 508 from (518, 0), an admission phase without a take
    model = held_model()
    model.expiry_reported(Time(519, 0))
    model.output_credit(Time(519, 1), CHANNEL_SERVICE)
    assert any("crossing 10 due in cycle 4144 is not released" in problem for problem in model.errors)


def test_held_usage_returns_after_the_copy():
    model = held_model()
    moves = backlog_moves()
    model.expiry_advanced(Time(518, 3))
    model.expiry_advanced(moves[11])

    # the hold returns no usage, so the record may still be held after the release
    model.send(Time(519, 1), 0, record(1, 519))
    take = model.take(Time(519, 1), 0)
    assert take.decision == Decision.EITHER
    model.resolve(take, False)

    # crossing 28 is released in (529, 5) and 29 is due in (530, 5), so once the summary in (530, 1) shows the
    # copy complete the return starts in (530, 3) at the latest
    for crossing in range(12, 28):
        model.expiry_advanced(moves[crossing])
    model.output_credit(Time(529, 6), CHANNEL_EVENT)
    assert model.output_word(Time(529, 7), CHANNEL_EVENT, encode_header(0x5A, 10, 1)) == []
    model.expiry_advanced(moves[28])
    model.output_credit(Time(530, 0), CHANNEL_EVENT)
    summary = encode_summary(0x5A, False, False, False, 1, 0)
    assert model.output_word(Time(530, 1), CHANNEL_EVENT, summary) == []
    model.expiry_reported(moves[29] - 2)
    decisions = []
    for phase in (2, 3):
        model.send(Time(530, phase), 0, record(phase, 530))
        take = model.take(Time(530, phase), 0)
        decisions.append(take.decision)
        if take.decision is Decision.EITHER:
            model.resolve(take, False)
    assert decisions == [Decision.EITHER, Decision.ADMIT]
    model.output_credit(Time(530, 4), CHANNEL_EVENT)
    assert model.output_word(Time(530, 5), CHANNEL_EVENT, encode_record(False, 0, record(0, 10))) == []
    assert model.errors == []


def test_held_return_waits_for_a_phase_3_clear_of_releases():
    model = held_model()
    moves = backlog_moves()
    model.expiry_advanced(Time(518, 3))

    # the copy is complete by (519, 0), but releases start every four cycles up to (524, 0) and in (524, 5), so
    # the first phase 3 with none in the six cycles up to it is that of crossing 525
    model.output_credit(Time(518, 4), CHANNEL_EVENT)
    assert model.output_word(Time(518, 5), CHANNEL_EVENT, encode_header(0x5A, 10, 1)) == []
    model.output_credit(Time(518, 6), CHANNEL_EVENT)
    model.expiry_advanced(moves[11])
    summary = encode_summary(0x5A, False, False, False, 1, 0)
    assert model.output_word(Time(519, 0), CHANNEL_EVENT, summary) == []
    for crossing in range(12, 24):
        model.expiry_advanced(moves[crossing])
    model.expiry_reported(Time(525, 6))
    decisions = []
    for phase in (2, 3):
        model.send(Time(525, phase), 0, record(phase, 525))
        take = model.take(Time(525, phase), 0)
        decisions.append(take.decision)
        if take.decision is Decision.EITHER:
            model.resolve(take, False)
    assert decisions == [Decision.EITHER, Decision.ADMIT]
    assert model.errors == []


def reported_hold_model():
    # the copy of crossing 10 is complete by (519, 0), and the first phase 3 clear of releases is that of crossing 525
    model = held_model()
    model.monitor_holds()
    moves = backlog_moves()
    model.held_changed(Time(518, 0), 1)
    model.expiry_advanced(Time(518, 3))
    model.output_credit(Time(518, 4), CHANNEL_EVENT)
    assert model.output_word(Time(518, 5), CHANNEL_EVENT, encode_header(0x5A, 10, 1)) == []
    model.output_credit(Time(518, 6), CHANNEL_EVENT)
    model.expiry_advanced(moves[11])
    summary = encode_summary(0x5A, False, False, False, 1, 0)
    assert model.output_word(Time(519, 0), CHANNEL_EVENT, summary) == []
    for crossing in range(12, 24):
        model.expiry_advanced(moves[crossing])
    return model


def test_reported_hold_places_the_return():
    model = reported_hold_model()
    model.held_changed(Time(525, 3), 0)
    model.holds_reported(Time(525, 6))
    model.expiry_reported(Time(525, 6))
    decisions = []
    for phase in (2, 3):
        model.send(Time(525, phase), 0, record(phase, 525))
        decisions.append(model.take(Time(525, phase), 0).decision)
    assert decisions == [Decision.REFUSE, Decision.ADMIT]
    assert model.errors == []


def test_late_held_return_is_reported():
    model = reported_hold_model()
    model.holds_reported(Time(525, 6))
    model.expiry_reported(Time(525, 6))
    model.output_credit(Time(525, 6), CHANNEL_SERVICE)
    assert any("return of crossing 10 held in cycle 4144 due in cycle 4203 has not started" in problem
               for problem in model.errors)

    model = reported_hold_model()
    model.held_changed(Time(526, 3), 0)
    model.holds_reported(Time(526, 3))
    model.expiry_reported(Time(526, 3))
    model.output_credit(Time(526, 3), CHANNEL_SERVICE)
    assert any("return of crossing 10 starts in cycle 4211, due in cycle 4203" in problem for problem in model.errors)


def test_hold_without_a_release_is_reported():
    model = held_model()
    model.monitor_holds()
    model.held_changed(Time(517, 6), 1)
    model.expiry_advanced(Time(518, 3))
    model.output_credit(Time(518, 4), CHANNEL_SERVICE)
    assert any("no release started" in problem for problem in model.errors)


def test_run_cap_after_a_window_change():
    # a window of 2 covers crossings 10 and 11 with caps of 128, and a window of 4 from crossing 11 then leaves
    # 128 of the event buffer to its three new runs
    model = fresh(latency=4)
    model.apb_write(Time(0, 1), ADDRESS_WINDOW, 2)
    assert model.trigger(Time(14, 2), 0x01).crossing == 10
    model.apb_write(Time(14, 3), ADDRESS_WINDOW, 4)
    assert model.trigger(Time(15, 2), 0x02).crossing == 11
    caps = [[(cap.low, cap.high) for cap in expected.cap] for expected in model.expected_events()]
    assert caps == [[(128, 128)] * 2, [(128, 128)] + [(32, 32)] * 3]


def test_hold_untrusts_the_audit():
    # a release with uncorrectable column counts returns nothing, and the audit restores the usage only in a
    # pass that meets no hold
    model = KhbModel(scrubber=True)
    model.monitor_expiry()
    model.apb_write(Time(0, 0), ADDRESS_LATENCY, 500)
    model.ready(Time(0, 3))
    model.send(Time(10, 0), 0, record(0, 10))
    assert model.take(Time(10, 0), 0).decision == Decision.ADMIT
    model.send(Time(11, 1), 1, record(1, 11))
    assert model.take(Time(11, 1), 1).decision == Decision.ADMIT
    model.upset(Time(11, 2), "count", 10, [1, 2])
    for crossing in range(-1, 10):
        model.expiry_advanced(Time(crossing + 502, 0))
    assert model.trigger(Time(511, 2), 0x5B).crossing == 11
    model.expiry_advanced(Time(512, 0))
    model.output_credit(Time(512, 3), CHANNEL_SERVICE)
    due = model.audit_deadline()
    assert due is not None and due < Time(2000, 0).cycle

    # crossing 11 is covered and held in (519, 0), and its return stays open while its summary has not been seen
    model.expiry_advanced(Time(519, 3))
    model.output_credit(Time(519, 7), CHANNEL_SERVICE)
    assert model.audit_deadline() > due
    assert model.errors == []


def test_trigger_at_queue_edge_settles_from_headers():
    model = fresh(latency=4)
    for index in range(32):
        assert model.trigger(Time(10 + index, 1), index).outcome is TriggerOutcome.ACCEPTED
    cycle = Time(42, 0).cycle
    for tag, crossing in ((0, 6),):
        model.output_credit(cycle - 2, CHANNEL_EVENT)
        model.output_credit(cycle - 1, CHANNEL_EVENT)
        assert model.output_word(cycle, CHANNEL_EVENT, encode_header(tag, crossing, 1)) == []
        assert model.output_word(cycle + 1, CHANNEL_EVENT, encode_summary(tag, False, False, False, 0, 0)) == []

    # the first entry is freed within four cycles of its summary
    assert model.trigger(Time(42, 3), 100).outcome is TriggerOutcome.EITHER
    words = []
    for index in range(1, 32):
        words += [encode_header(index, 6 + index, 1), encode_summary(index, False, False, False, 0, 0)]
    words += [encode_header(100, 38, 1), encode_summary(100, False, False, False, 0, 0)]
    assert send_words(model, Time(44, 0), words) == []
    assert model.outstanding() == ([], [])


def test_expiry_observation_pins_return():
    # crossings -1 .. 10 are released in the settle cycles of crossings 4 .. 15
    model = fresh(latency=4)
    model.apb_write(Time(0, 1), ADDRESS_QUOTA, 1)
    for crossing in range(4, 10):
        model.expiry_advanced(Time(crossing, 5 + 3))
    model.send(Time(10, 0), 0, record(0, 10))
    assert model.take(Time(10, 0), 0).decision == Decision.ADMIT
    for crossing in range(10, 16):
        model.expiry_advanced(Time(crossing, 5 + 3))
    model.send(Time(16, 0), 0, record(1, 16))
    assert model.take(Time(16, 0), 0).decision == Decision.ADMIT
    assert model.errors == []


def test_late_release_is_reported():
    model = fresh(latency=4)
    for crossing in range(4, 10):
        model.expiry_advanced(Time(crossing, 5 + 3))
    # crossing 5 is passed in crossing 10 and has no trigger, so g = (10, 5)
    model.expiry_advanced(Time(11, 5 + 3))
    problems = model.errors
    assert len(problems) == 1 and "released in cycle 93, due in cycle 85" in problems[0]


def catch_up_model(column=0):
    # latency 6 -> 4 at crossing 21: the trigger pointer steps 14 -> 16, so crossings 14 and 15
    # are due at the settle cycle 173 (21, 5); 15 follows four cycles later in the free cycle 177,
    # its expiry move is at the end of 180 and column 0 sees the return from 179
    model = fresh(latency=6)
    model.apb_write(Time(0, 1), ADDRESS_QUOTA + 4 * column, 1)
    model.send(Time(15, 0), column, record(0, 15))
    assert model.take(Time(15, 0), column).decision == Decision.ADMIT
    model.apb_write(Time(20, 2), ADDRESS_LATENCY, 4)
    assert [model.trigger_pointer(n) for n in (20, 21, 22)] == [14, 16, 18]
    return model


def test_late_take_leaves_the_cycle_to_release():
    # a late record taken in the free cycle 177 does not read the index, so crossing 15 is due in it
    model = fresh(latency=6)
    for crossing in range(-1, 13):
        model.expiry_advanced((crossing + 8) * 8)
    model.apb_write(Time(20, 2), ADDRESS_LATENCY, 4)
    model.expiry_advanced(168)
    model.expiry_advanced(176)
    model.send(Time(22, 1), 3, record(2, 3))
    assert model.take(Time(22, 1), 3).decision == Decision.LATE
    model.expiry_advanced(181)
    problems = model.errors
    assert len(problems) == 1 and "released in cycle 178, due in cycle 177" in problems[0]


def test_catch_up_release_seen_after_expiry_move():
    model = catch_up_model()
    model.send(Time(22, 6), 0, record(1, 22))
    assert model.take(Time(22, 7), 0).decision == Decision.ADMIT


def test_catch_up_release_not_seen_before_it_starts():
    # a take in 177 moves the release to 178, and group 0 is seen from 180
    model = catch_up_model()
    model.send(Time(22, 0), 0, record(1, 22))
    assert model.take(Time(22, 1), 0).decision == Decision.REFUSE


@pytest.mark.parametrize("busy, decision", [(False, Decision.ADMIT), (True, Decision.REFUSE)])
def test_catch_up_release_waits_for_a_free_cycle(busy, decision):
    # column 4 is in group 1, seen from g + 3 + 1 + 1 - 2 = g + 3: g = 177 gives 180, and a
    # take in 177 moves g to 178, so 181
    model = catch_up_model(4)
    if busy:
        model.send(Time(22, 0), 3, record(1, 22))
        assert model.take(Time(22, 1), 3).decision == Decision.ADMIT
    model.send(Time(22, 2), 4, record(2, 22))
    assert model.take(Time(22, 4), 4).decision == decision


def test_resolve_narrows_later_decisions():
    # crossing 10 is covered by a trigger, so its release waits for a copy the model cannot see
    model = fresh(latency=4)
    model.apb_write(Time(0, 1), ADDRESS_QUOTA, 1)
    model.send(Time(10, 0), 0, record(0, 10))
    assert model.take(Time(10, 0), 0).decision == Decision.ADMIT
    assert model.trigger(Time(14, 1), 0x10).crossing == 10

    # the release may have been seen from 127 on
    model.send(Time(16, 0), 0, record(1, 16))
    either = model.take(Time(16, 0), 0)
    assert either.decision == Decision.EITHER
    model.resolve(either, True)
    assert either.decision == Decision.ADMIT
    model.send(Time(16, 1), 0, record(2, 16))
    assert model.take(Time(16, 1), 0).decision == Decision.REFUSE
    refused = model.counter(ADDRESS_REFUSED, Time(18, 0))
    assert (refused.low, refused.high) == (1, 1)


def test_resolve_against_a_certain_decision_is_reported():
    model = fresh()
    model.send(Time(2, 0), 0, record(0, 2))
    take = model.take(Time(2, 0), 0)
    assert take.decision == Decision.ADMIT
    model.resolve(take, False)
    assert len(model.errors) == 1 and "expected ADMIT" in model.errors[0]


def test_open_trigger_settled_as_lost():
    model = fresh(latency=4)
    for index in range(32):
        model.trigger(Time(10 + index, 1), index)
    words = []
    for index in range(32):
        words += [encode_header(index, 6 + index, 1), encode_summary(index, False, False, False, 0, 0)]
    # a trigger just after the first event's summary may still find 32 entries taken
    problems = []
    cycle = Time(42, 0).cycle
    for word in words:
        model.output_credit(cycle, CHANNEL_EVENT)
        problems += model.output_word(cycle + 1, CHANNEL_EVENT, word)
        cycle += 2
        if word == words[1]:
            assert model.trigger(cycle, 0x77).outcome is TriggerOutcome.EITHER
    assert problems == []
    model.settle_open_triggers(Time(70, 0))
    assert model.outstanding() == ([], [])
    assert model.finish(Time(71, 0)) == []


def test_open_trigger_held_by_a_raised_latency_stays_open():
    model = fresh(latency=4)
    for index in range(32):
        model.trigger(Time(10 + index, 1), index)
    model.apb_write(Time(41, 2), ADDRESS_WINDOW, 3)
    words = []
    for index in range(32):
        words += [encode_header(index, 6 + index, 1), encode_summary(index, False, False, False, 0, 0)]
    cycle = Time(42, 0).cycle
    for word in words:
        model.output_credit(cycle, CHANNEL_EVENT)
        assert model.output_word(cycle + 1, CHANNEL_EVENT, word) == []
        cycle += 2
        if word == words[1]:
            edge = model.trigger(cycle, 0x77)
            assert (edge.outcome, edge.crossing, edge.window) == (TriggerOutcome.EITHER, 38, 3)

            # the pointer then holds at 38 until crossing 138, so crossing 40 closes in crossing 140
            model.apb_write(cycle, ADDRESS_LATENCY, 100)
    model.settle_open_triggers(Time(70, 0))
    assert len(model.outstanding()[0]) == 1
    model.settle_open_triggers(Time(143, 0))
    assert len(model.outstanding()[0]) == 1
    model.settle_open_triggers(Time(144, 0))
    assert model.outstanding() == ([], [])
    assert model.finish(Time(145, 0)) == []


def test_trigger_at_pointer_511_after_reset():
    # crossing 511 is at the trigger pointer from crossing 0, so its event may leave at once
    model = fresh()
    result = model.trigger(Time(10, 2), 0x01)
    assert (result.outcome, result.crossing) == (TriggerOutcome.ACCEPTED, -1)
    words = [encode_header(0x01, 511, 1), encode_summary(0x01, False, False, False, 0, 0)]
    assert send_words(model, Time(11, 0), words) == []


def test_monitored_release_with_pinned_return():
    # crossing k is passed in crossing k + 5, released from (k + 5, 5) and the expiry pointer moves
    # at the end of (k + 6, 0); for crossing 10 that is 128, so group 0 is seen from 127, group 1 from 128
    model = KhbModel()
    model.monitor_expiry()
    model.apb_write(Time(0, 0), ADDRESS_LATENCY, 4)
    model.apb_write(Time(0, 1), ADDRESS_QUOTA, 1)
    model.apb_write(Time(0, 2), ADDRESS_QUOTA + 4 * 5, 1)
    model.ready(Time(0, 3))
    for crossing in range(5, 10):
        model.expiry_advanced(Time(crossing, 0))
    for column in (0, 5):
        model.send(Time(10, 0), column, record(column, 10))
    model.expiry_advanced(Time(10, 0))
    assert model.take(Time(10, 0), 0).decision == Decision.ADMIT
    assert model.take(Time(10, 1), 5).decision == Decision.ADMIT
    for crossing in range(11, 16):
        model.expiry_advanced(Time(crossing, 0))

    decisions = []
    for time, column in ((Time(15, 4), 0), (Time(15, 7), 5), (Time(16, 0), 0), (Time(16, 1), 5)):
        model.send(time, column, record(time.cycle, time.crossing))
        if time == Time(16, 0):
            model.expiry_advanced(time)
        decisions.append(model.take(time, column).decision)
    assert decisions == [Decision.REFUSE, Decision.REFUSE, Decision.ADMIT, Decision.ADMIT]
    assert model.errors == []



def covered_release_model():
    # crossing 10 holds the only record of column 0 and a trigger covers it, so its release waits for the copy
    model = KhbModel()
    model.monitor_expiry()
    model.apb_write(Time(0, 0), ADDRESS_LATENCY, 4)
    model.apb_write(Time(0, 1), ADDRESS_QUOTA, 1)
    model.ready(Time(0, 3))
    for crossing in range(5, 10):
        model.expiry_advanced(Time(crossing, 0))
    model.send(Time(10, 0), 0, record(0, 10))
    model.expiry_advanced(Time(10, 0))
    assert model.take(Time(10, 0), 0).decision == Decision.ADMIT
    for crossing in range(11, 15):
        model.expiry_advanced(Time(crossing, 0))
    assert model.trigger(Time(14, 2), 1).outcome == TriggerOutcome.ACCEPTED
    model.expiry_advanced(Time(15, 0))
    model.send(Time(15, 6), 0, record(1, 15))
    return model


def test_move_reported_ahead_settles_the_take():
    model = covered_release_model()
    assert model.take(Time(15, 7), 0).decision == Decision.EITHER

    # the move at the end of (16, 0) is seen by a take in (15, 7)
    model = covered_release_model()
    model.expiry_advanced(Time(16, 0), ahead=True)
    model.expiry_reported(Time(16, 0))
    assert model.take(Time(15, 7), 0).decision == Decision.ADMIT
    model.send(Time(16, 1), 0, record(2, 16))
    assert model.take(Time(16, 1), 0).decision == Decision.REFUSE
    assert model.counter(ADDRESS_REFUSED, Time(17, 0)) == Range(1, 1)

    # no move up to (16, 0), so the copy still holds the crossing
    model = covered_release_model()
    model.expiry_reported(Time(16, 0))
    assert model.take(Time(15, 7), 0).decision == Decision.REFUSE
    assert model.errors == []


def test_pointer_upset_counts_once():
    model = fresh()
    model.upset(Time(2, 3), "timebase", 1, [4])
    assert model.counter(ADDRESS_POINTER_DISAGREEMENTS, Time(4, 0)) == Range(1, 1)


def test_quarantine_needs_a_deposit():
    model = fresh()
    model.bank_quarantined(Time(1, 0), 2)
    assert len(model.errors) == 1 and "bank 2" in model.errors[0]
    model = fresh()
    model.upset(Time(1, 0), "link2", 7, [0, 1])
    model.bank_quarantined(Time(2, 0), 2)
    assert model.errors == []


def test_settled_trigger_counts_exactly():
    model = fresh(latency=4)
    for index in range(32):
        assert model.trigger(Time(5 + index, 1), index).outcome == TriggerOutcome.ACCEPTED
    words = []
    for index in range(32):
        words += [encode_header(index, index, 1), encode_summary(index, False, False, False, 0, 0)]
    send_words(model, Time(40, 0), words[:2])
    # the first entry frees within four cycles of its summary, so the next trigger is open
    outcome = model.trigger(Time(40, 4), 99).outcome
    assert outcome == TriggerOutcome.EITHER
    send_words(model, Time(41, 0), words[2:] + [encode_header(99, 36, 1), encode_summary(99, False, False,
                                                                                            False, 0, 0)])
    assert model.counter(ADDRESS_TRIGGERS_ACCEPTED, Time(60, 0)) == Range(33, 33)
    assert model.counter(ADDRESS_TRIGGERS_LOST, Time(60, 0)) == Range(0, 0)

def test_monitored_release_missing_is_reported():
    model = KhbModel()
    model.monitor_expiry()
    model.ready(Time(0, 0))
    # crossing 511 is passed in crossing 100 and due at (100, 5), so the pointer moves at (101, 0)
    model.send(Time(101, 0), 0, record(0, 101))
    model.take(Time(101, 0), 0)
    assert model.errors == []
    model.send(Time(101, 0), 0, record(1, 101))
    model.take(Time(101, 1), 0)
    assert len(model.errors) == 1 and "due in cycle 805" in model.errors[0]


def overlap_cap_model():
    # 70 records in crossing 21; a window-2 trigger covers it first (cap 128), a window-4 one next (cap 64)
    model = fresh()
    model.apb_write(Time(0, 1), ADDRESS_WINDOW, 2)
    slots = take_slots(21)
    records = []
    for index in range(70):
        time = next(slots)
        column = 1 + index % 2
        model.send(time, column, record(index, 21))
        assert model.take(time, column).decision == Decision.ADMIT
        records.append((column, record(index, 21)))
    assert model.trigger(Time(120, 1), 0x0A).crossing == 20
    model.apb_write(Time(120, 3), ADDRESS_WINDOW, 4)
    assert model.trigger(Time(121, 1), 0x0B).crossing == 21
    return model, records


def test_shared_run_takes_the_cap_of_the_first_trigger():
    model, records = overlap_cap_model()
    words = [encode_header(0x0A, 20, 2), encode_summary(0x0A, False, False, False, 70, 0)]
    words += [encode_record(False, column, value) for column, value in records]
    words += [encode_header(0x0B, 21, 4), encode_summary(0x0B, False, False, False, 70, 0)]
    words += [encode_record(False, column, value) for column, value in records]
    assert send_words(model, Time(125, 0), words) == []


def test_shared_run_cut_to_the_later_cap_is_reported():
    model, records = overlap_cap_model()
    words = [encode_header(0x0A, 20, 2), encode_summary(0x0A, False, False, False, 70, 0)]
    words += [encode_record(False, column, value) for column, value in records]
    words += [encode_header(0x0B, 21, 4), encode_summary(0x0B, False, False, False, 64, 0b110)]
    words += [encode_record(False, column, value) for column, value in records[:64]]
    problems = send_words(model, Time(125, 0), words)
    assert len(problems) == 6 and all("missing from crossing 21" in problem for problem in problems)


@pytest.mark.parametrize("truncated, flag, problems", [(0xFFFF, True, 0), (0x0001, True, 1), (0xFFFF, False, 1)])
def test_uncorrectable_drop_mask_truncates_every_column(truncated, flag, problems):
    model = fresh()
    model.upset(Time(3, 0), "drop", 10, [4, 9])
    model.send(Time(10, 0), 0, record(0, 10))
    assert model.take(Time(10, 0), 0).decision == Decision.ADMIT
    model.trigger(Time(110, 2), 0x33)
    words = [encode_header(0x33, 10, 1), encode_summary(0x33, flag, False, False, 1, truncated),
             encode_record(False, 0, record(0, 10))]
    assert len(send_words(model, Time(111, 0), words)) == problems


def test_copy_after_the_deadline_counts_cap_drops():
    # 80 records of crossing 5 at window 4 (cap 64), copied after the slot deadline from the kept slot word
    model = fresh(latency=500)
    model.apb_write(Time(0, 1), ADDRESS_WINDOW, 4)
    slots = take_slots(5)
    kept = []
    for index in range(80):
        time = next(slots)
        column = 1 + index % 2
        model.send(time, column, record(index, 5))
        assert model.take(time, column).decision == Decision.ADMIT
        kept.append((column, record(index, 5)))
    assert model.trigger(Time(505, 1), 0x66).crossing == 5
    words = [encode_header(0x66, 5, 4), encode_summary(0x66, False, False, False, 64, 0b110)]
    words += [encode_record(False, column, value) for column, value in kept[:64]]
    assert send_words(model, Time(520, 0), words) == []
    drops = model.counter(0x110, Time(560, 0))
    assert (drops.low, drops.high) == (16, 16)


# quarantine, rebuild and audit

def walk_model(broken=("link1",)):
    # crossing 10 at latency 4: columns 1, 2 and 3 before the deposit, column 4 after it
    model = fresh(latency=4)
    for phase, column in ((0, 1), (1, 2), (2, 3)):
        model.send(Time(10, phase), column, record(column, 10))
        assert model.take(Time(10, phase), column).decision == Decision.ADMIT
    for memory in broken:
        model.upset(Time(10, 4), memory, 300, [0, 1], slot=10)
    model.send(Time(10, 6), 4, record(4, 10))
    assert model.take(Time(10, 7), 4).decision == Decision.ADMIT
    assert model.trigger(Time(14, 1), 0x44).crossing == 10

    # STATUS still shows bank 1 in service after the takes
    model.apb_read(Time(14, 2), ADDRESS_STATUS)
    return model


@pytest.mark.parametrize("flag, columns, truncated, problem", [
    (True, (1, 3, 4), 1 << 2, None),
    (True, (4,), 0b1110, None),
    (False, (1, 3, 4), 1 << 2, "misses the uncorrectable flag"),
    (True, (1, 2, 3, 4), 0, "went past an uncorrectable link word"),
    (True, (1, 2, 3), 1 << 4, "missing from crossing 10"),
    (True, (1, 3, 4), 0b0110, "not expected"),
])
def test_walk_stops_at_link_word(flag, columns, truncated, problem):
    model = walk_model()
    words = [encode_header(0x44, 10, 1), encode_summary(0x44, flag, False, False, len(columns), truncated)]
    words += [encode_record(False, column, record(column, 10)) for column in columns]
    problems = send_words(model, Time(16, 0), words)
    if problem is None:
        assert problems == []
    else:
        assert any(problem in text for text in problems), problems


def test_link_word_of_free_entry_loses_nothing():
    model = fresh(latency=4)
    model.upset(Time(2, 0), "link3", 100, [0, 1])
    for phase, column in ((0, 5), (1, 6)):
        model.send(Time(10, phase), column, record(column, 10))
        model.take(Time(10, phase), column)
    model.trigger(Time(14, 1), 0x45)
    model.apb_read(Time(14, 2), ADDRESS_STATUS)
    words = [encode_header(0x45, 10, 1), encode_summary(0x45, False, False, False, 1, 1 << 6),
             encode_record(False, 5, record(5, 10))]
    problems = send_words(model, Time(16, 0), words)
    assert len(problems) == 1 and "missing from crossing 10" in problems[0]


@pytest.mark.parametrize("truncated, problems", [(0xFFFF, 0), (0x000C, 1)])
def test_bad_list_and_counts_truncate_every_column(truncated, problems):
    model = fresh(latency=4)
    model.upset(Time(3, 0), "list1", 10, [20, 21])
    model.upset(Time(3, 0), "count", 10, [0, 1])
    for phase, column in ((0, 2), (1, 3)):
        model.send(Time(10, phase), column, record(column, 10))
        assert model.take(Time(10, phase), column).decision == Decision.REFUSE
    model.trigger(Time(14, 1), 0x46)
    words = [encode_header(0x46, 10, 1), encode_summary(0x46, True, False, False, 0, truncated)]
    assert len(send_words(model, Time(16, 0), words)) == problems


def test_take_as_bank_leaves_service():
    # threshold 0: column 0 may hold h shared entries while 16 h < free, so h <= 180 at a pool of
    # 3072 and h <= 120 at 2048; the 186th record (h = 121) depends on bank 3
    model = fresh(latency=500)
    model.apb_write(Time(0, 1), ADDRESS_THRESHOLD, 0)
    model.upset(Time(1, 0), "link3", 100, [0, 1])
    decisions, _ = fill(model, 0, 185, first_crossing=2)
    assert decisions == [Decision.ADMIT] * 185
    model.send(Time(40, 0), 0, record(1, 40))
    edge = model.take(Time(40, 0), 0)
    assert edge.decision == Decision.ADMIT

    # STATUS read in (40, 1) still showed bank 3, the read in (41, 0) shows it gone
    relaxed = model.bank_quarantined(Time(41, 0), 3, since=Time(40, 1))
    assert relaxed == [edge] and edge.decision == Decision.EITHER
    assert model.counter(ADDRESS_REFUSED, Time(42, 0)) == Range(0, 1)
    model.resolve(edge, True)
    model.send(Time(41, 0), 0, record(2, 41))
    assert model.take(Time(41, 1), 0).decision == Decision.REFUSE
    assert model.counter(ADDRESS_REFUSED, Time(43, 0)) == Range(1, 1)
    assert model.errors == []


def unseen_quarantine_model():
    # bank 3 may leave service at any time after the deposit, and STATUS last showed it in (20, 0)
    model = fresh(latency=500)
    model.upset(Time(1, 0), "link3", 100, [0, 1])
    model.apb_read(Time(20, 0), ADDRESS_STATUS)
    model.send(Time(20, 2), 3, record(1, 20))
    take = model.take(Time(20, 2), 3)
    assert take.decision == Decision.ADMIT
    assert model.apb_write(Time(21, 0), 0x020, ADDRESS_REFUSED + 12) is False
    assert take.decision == Decision.EITHER
    return model, take


def readback_refused(model, value):
    model.output_credit(Time(21, 2), CHANNEL_SERVICE)
    return model.output_word(Time(21, 4), CHANNEL_SERVICE, encode_service(SERVICE_READBACK, ADDRESS_REFUSED + 12,
                                                                          value))


@pytest.mark.parametrize("value", [0, 1])
def test_refusal_before_status_shows_quarantine(value):
    model, take = unseen_quarantine_model()
    assert readback_refused(model, value) == []
    assert take.decision == (Decision.ADMIT if value == 0 else Decision.REFUSE)
    model.bank_quarantined(Time(22, 0), 3, since=Time(20, 0))
    model.apb_read(Time(22, 0), ADDRESS_STATUS)
    assert model.errors == []


def test_refusal_without_quarantine_is_reported():
    model, take = unseen_quarantine_model()
    assert readback_refused(model, 1) == []
    model.apb_read(Time(22, 0), ADDRESS_STATUS)
    assert len(model.errors) == 1 and "no bank left service" in model.errors[0]


def test_status_in_service_settles_open_takes():
    model, take = unseen_quarantine_model()
    assert model.counter(ADDRESS_REFUSED + 12, Time(21, 1)) == Range(0, 1)
    model.apb_read(Time(22, 0), ADDRESS_STATUS)
    assert take.decision == Decision.ADMIT
    assert model.counter(ADDRESS_REFUSED + 12, Time(22, 1)) == Range(0, 0)
    assert model.errors == []


def test_take_given_after_a_refused_read_of_its_cycle():
    # the read opens the takes up to its own cycle, and the take of that cycle comes in after it
    model = fresh(latency=500)
    model.upset(Time(1, 0), "link3", 100, [0, 1])
    model.apb_read(Time(20, 0), ADDRESS_STATUS)
    model.send(Time(20, 1), 3, record(1, 20))
    assert model.apb_read(Time(20, 2), ADDRESS_REFUSED + 12) == Range(0, 0)
    take = model.take(Time(20, 2), 3)
    assert model.apb_read(Time(21, 0), ADDRESS_REFUSED + 12) == Range(0, 1)
    assert take.decision == Decision.EITHER
    assert model.apb_read(Time(21, 1), ADDRESS_REFUSED + 12) == Range(0, 1)
    model.bank_quarantined(Time(22, 0), 3, since=Time(20, 0))
    model.apb_read(Time(22, 0), ADDRESS_STATUS)
    assert take.decision == Decision.EITHER
    assert model.errors == []


def test_event_before_status_shows_quarantine():
    # latency 4: the record of crossing 20 is missing from its event, and only the next STATUS read tells
    model = fresh(latency=4)
    model.upset(Time(1, 0), "link3", 100, [0, 1])
    model.apb_read(Time(19, 0), ADDRESS_STATUS)
    model.send(Time(20, 0), 3, record(1, 20))
    take = model.take(Time(20, 0), 3)
    model.trigger(Time(24, 1), 0x47)
    words = [encode_header(0x47, 20, 1), encode_summary(0x47, False, False, False, 0, 1 << 3)]
    assert send_words(model, Time(26, 0), words) == []
    assert take.decision == Decision.REFUSE
    model.apb_read(Time(28, 0), ADDRESS_STATUS)
    assert len(model.errors) == 1 and "no bank left service" in model.errors[0]


def rebuild_model(scrubber=True):
    # latency 4: crossing k is released from (k + 5, 5) and the expiry pointer moves at the end of 8 (k + 6)
    model = KhbModel(scrubber=scrubber)
    model.monitor_expiry()
    model.apb_write(Time(0, 0), ADDRESS_LATENCY, 4)
    model.ready(Time(0, 1))
    feed_moves(model, 72)
    model.upset(Time(9, 0), "link2", 7, [0, 1])
    feed_moves(model, 83)
    assert model.bank_quarantined(Time(10, 3), 2, since=Time(10, 0)) == []
    return model


def feed_moves(model, last_cycle):
    crossing = model.expiry_advances - 1
    while 8 * (crossing + 6) <= last_cycle:
        model.expiry_advanced(8 * (crossing + 6))
        crossing += 1


def test_rebuild_window():
    # the quarantine began in crossing 10, released with the move in cycle 128
    model = rebuild_model()
    feed_moves(model, 1000)
    assert model.restore_window(2) == (128 + 1024, 128 + 1024 + 16)
    assert model.apb_read(1000, ADDRESS_STATUS) == frozenset({0x41})
    feed_moves(model, 1160)
    assert model.apb_read(1160, ADDRESS_STATUS) == frozenset({0x41, 0x01})
    feed_moves(model, 1170)
    assert model.apb_read(1170, ADDRESS_STATUS) == frozenset({0x01})
    model.bank_restored(1170, 2, since=1160)
    feed_moves(model, 1184)
    assert model.apb_read(1180, ADDRESS_STATUS) == frozenset({0x01})
    assert model.errors == []


def test_early_return_to_service_is_reported():
    model = rebuild_model()
    feed_moves(model, 1100)
    model.bank_restored(1100, 2, since=1090)
    assert len(model.errors) == 1 and "before its rebuild" in model.errors[0]


def test_no_return_to_service_without_scrubber():
    model = rebuild_model(scrubber=False)
    feed_moves(model, 3000)
    assert model.restore_window(2) == (None, None)
    assert model.apb_read(3000, ADDRESS_STATUS) == frozenset({0x41})
    model.bank_restored(3000, 2, since=2990)
    assert len(model.errors) == 1 and "without the scrubber" in model.errors[0]


def audit_model(scrubber):
    # two records of column 0 (quota 2) in crossing 10, then its column counts turn uncorrectable
    model = KhbModel(scrubber=scrubber)
    model.apb_write(Time(0, 0), ADDRESS_LATENCY, 4)
    model.apb_write(Time(0, 1), ADDRESS_QUOTA, 2)
    model.ready(Time(0, 2))
    for phase in (0, 1):
        model.send(Time(10, phase), 0, record(phase, 10))
        assert model.take(Time(10, phase), 0).decision == Decision.ADMIT
    model.upset(Time(10, 3), "count", 10, [0, 1])
    model.send(Time(12, 0), 0, record(2, 12))
    assert model.take(Time(12, 0), 0).decision == Decision.REFUSE
    return model


def test_audit_reloads_lost_usage():
    # crossing 10 is released from (15, 5) = 125 and column 0 is in group 0, due at 127 + 2 x 512 x 8
    model = audit_model(True)
    model.send(Time(20, 0), 0, record(3, 20))
    assert model.audit_deadline() == 127 + 8192
    waiting = model.take(Time(20, 0), 0)
    assert waiting.decision == Decision.EITHER
    model.resolve(waiting, False)
    model.send(Time(1039, 5), 0, record(4, 1039))
    assert model.take(Time(1039, 6), 0).decision == Decision.EITHER
    model = audit_model(True)
    decisions = []
    for phase in (0, 1, 2):
        model.send(Time(1040, phase), 0, record(5 + phase, 1040))
        decisions.append(model.take(Time(1040, phase), 0).decision)
    assert decisions == [Decision.ADMIT, Decision.ADMIT, Decision.REFUSE]
    assert model.audit_deadline() is None


def test_lost_usage_stays_without_audit():
    model = audit_model(False)
    model.send(Time(1040, 0), 0, record(5, 1040))
    assert model.take(Time(1040, 0), 0).decision == Decision.REFUSE
    assert model.audit_deadline() is None


@pytest.mark.parametrize("value, decision", [(0, Decision.ADMIT), (1, Decision.REFUSE)])
def test_refusal_count_settles_the_edge_take(value, decision):
    model = fresh(latency=500)
    model.apb_write(Time(0, 1), ADDRESS_THRESHOLD, 0)
    model.upset(Time(1, 0), "link3", 100, [0, 1])
    fill(model, 0, 185, first_crossing=2)
    model.send(Time(40, 0), 0, record(1, 40))
    edge = model.take(Time(40, 0), 0)
    model.bank_quarantined(Time(41, 0), 3, since=Time(40, 1))
    assert model.refusals_seen(Time(41, 2), 0, value) == 1
    assert edge.decision == decision
    assert model.counter(ADDRESS_REFUSED, Time(42, 0)) == Range(value, value)


# slots that hold no crossing

def idle_model(memory, passes, scrubber=True):
    # latency 4: the deposit at the end of cycle 80 goes into slot 100, which holds no crossing, and crossing
    # 100 opens in cycle 800, so a walker grant presented by cycle 799 must come from a pass ending by 798
    model = KhbModel(scrubber=scrubber)
    model.monitor_expiry()
    model.monitor_index_passes()
    model.apb_write(Time(0, 0), ADDRESS_LATENCY, 4)
    model.ready(Time(0, 1))
    feed_moves(model, 80)
    model.upset(Time(10, 0), memory, 100, [0, 1])
    for end in passes:
        feed_moves(model, end)
        model.index_pass_ended(end)
    feed_moves(model, 800)
    return model


def idle_take(model):
    model.send(Time(100, 0), 3, record(1, 100))
    return model.take(Time(100, 0), 3).decision


@pytest.mark.parametrize("passes, outcome, decision, counted", [
    ((82, 798), IdleOutcome.ZEROED, Decision.ADMIT, Range(0, 1)),
    ((300, 700), IdleOutcome.ZEROED, Decision.ADMIT, Range(0, 1)),
    ((81, 700), IdleOutcome.OPEN, Decision.EITHER, Range(0, 0xFFFF)),
    ((82, 799), IdleOutcome.OPEN, Decision.EITHER, Range(0, 0xFFFF)),
    ((), IdleOutcome.OPEN, Decision.EITHER, Range(0, 0xFFFF)),
])
def test_idle_slot_counts_cleared_by_walker(passes, outcome, decision, counted):
    model = idle_model("count", passes)
    assert idle_take(model) == decision
    assert [deposit.outcome for deposit in model.idle_deposits] == [outcome]
    assert model.idle_deposits[0].crossing == 100
    assert model.counter(ADDRESS_UNCORRECTABLE + 4 * 8, Time(101, 0)) == counted
    assert model.errors == []


def test_idle_slot_counts_kept_without_scrubber():
    model = idle_model("count", (300, 700), scrubber=False)
    assert idle_take(model) == Decision.REFUSE
    assert [deposit.outcome for deposit in model.idle_deposits] == [IdleOutcome.KEPT]


@pytest.mark.parametrize("passes, errors", [((300, 700), 1), ((300, 799), 0)])
def test_idle_slot_list_quarantines_only_when_open(passes, errors):
    model = idle_model("list2", passes)
    assert idle_take(model) == (Decision.ADMIT if errors else Decision.EITHER)
    model.bank_quarantined(Time(100, 3), 2, since=Time(100, 1))
    assert len(model.errors) == errors
    assert all("no uncorrectable word deposited" in error for error in model.errors)


def test_released_slot_holds_no_crossing():
    # crossing 5 moved the expiry pointer on in cycle 88, so slot 5 in cycle 160 waits for crossing 517,
    # while slot 18 holds the open crossing 18
    model = KhbModel(scrubber=True)
    model.monitor_expiry()
    model.monitor_index_passes()
    model.apb_write(Time(0, 0), ADDRESS_LATENCY, 4)
    model.ready(Time(0, 1))
    feed_moves(model, 160)
    model.upset(Time(20, 0), "count", 5, [0, 1])
    model.upset(Time(20, 0), "count", 18, [0, 1])
    assert [(deposit.slot, deposit.crossing) for deposit in model.idle_deposits] == [(5, 517)]
    model.send(Time(20, 1), 3, record(1, 18))
    assert model.take(Time(20, 1), 3).decision == Decision.REFUSE


def test_walk_losses_are_the_records_before_the_deposit():
    model = walk_model()
    records, least = model.walk_losses(10)
    assert sorted(records) == [(column, record(column, 10)) for column in (1, 2, 3)]
    assert least == 1
    assert model.walk_losses(11) == ([], 0)


def test_one_record_behind_the_break_is_the_loss():
    # only column 1 is taken before the deposit, so its record is exactly what the walk loses
    model = fresh(latency=4)
    model.send(Time(10, 0), 1, record(1, 10))
    assert model.take(Time(10, 0), 1).decision == Decision.ADMIT
    model.upset(Time(10, 3), "link0", 5, [0, 1], slot=10)
    for phase, column in ((4, 2), (7, 3)):
        model.send(Time(10, phase), column, record(column, 10))
        assert model.take(Time(10, phase), column).decision == Decision.ADMIT
    assert model.walk_losses(10) == ([(1, record(1, 10))], 1)


@pytest.mark.parametrize("columns, truncated, problem", [
    ((3, 4), 0b0110, None),
    ((2, 3, 4), 1 << 1, "went past an uncorrectable link word"),
])
def test_two_broken_lists_lose_two_records(columns, truncated, problem):
    model = walk_model(broken=("link1", "link2"))
    assert model.walk_losses(10)[1] == 2
    words = [encode_header(0x44, 10, 1), encode_summary(0x44, True, False, False, len(columns), truncated)]
    words += [encode_record(False, column, record(column, 10)) for column in columns]
    problems = send_words(model, Time(16, 0), words)
    if problem is None:
        assert problems == []
    else:
        assert any(problem in text for text in problems), problems


# counter upsets, banks out of service and prefetched entries

def shared_model():
    # column 0 holds 70 entries, six above its reserve, when the shared count turns uncorrectable in cycle
    # 160: it is first read uncorrectable in 160 or 161 and recounted up to 176 or 177
    model = fresh(latency=500)
    decisions, _ = fill(model, 0, 70)
    assert decisions == [Decision.ADMIT] * 70
    model.send(Time(19, 7), 0, record(1, 19))
    before = model.take(Time(19, 7), 0)
    assert before.decision == Decision.ADMIT
    model.upset(Time(20, 0), "shared", 0, [0, 1])
    assert before.decision == Decision.EITHER and model.relaxed_takes == [before]
    return model


@pytest.mark.parametrize("time, column, decision", [
    (Time(20, 0), 0, Decision.REFUSE),
    (Time(20, 4), 1, Decision.ADMIT),
    (Time(21, 4), 0, Decision.REFUSE),
    (Time(21, 7), 0, Decision.EITHER),
    (Time(22, 0), 0, Decision.ADMIT),
])
def test_shared_count_recount_refuses_above_reserve(time, column, decision):
    model = shared_model()
    model.send(time, column, record(2, time.crossing))
    assert model.take(time, column).decision == decision


def test_shared_count_upset_counts_once():
    model = shared_model()
    assert model.counter(ADDRESS_UNCORRECTABLE + 4 * 11, Time(20, 1)) == Range(0, 1)
    assert model.counter(ADDRESS_UNCORRECTABLE + 4 * 11, Time(22, 0)) == Range(1, 1)
    assert model.shared_count(Time(23, 0)) == Range(6, 7)


def banks_out_model():
    model = fresh(latency=500)
    for bank in (1, 2, 3):
        model.upset(Time(0, 1), f"link{bank}", 5, [0, 1])
    for bank in (1, 2, 3):
        model.bank_quarantined(Time(0, 2 + bank), bank)
    return model


def test_last_bank_takes_reserves_only():
    # pool capacity 0 with three banks out: column 0 gets its reserve of 64 and no more
    model = banks_out_model()
    decisions, last = fill(model, 0, 66)
    assert decisions == [Decision.ADMIT] * 64 + [Decision.REFUSE] * 2
    assert model.errors == []


def test_no_bank_in_service_refuses_everything():
    model = banks_out_model()
    model.upset(Time(1, 0), "link0", 5, [0, 1])
    model.bank_quarantined(Time(1, 1), 0)
    decisions, last = fill(model, 2, 3, first_crossing=2)
    assert decisions == [Decision.REFUSE] * 3
    model.send(Time(4, 0), 3, record(1, 511))
    assert model.take(Time(4, 0), 3).decision == Decision.LATE
    assert model.counter(ADDRESS_REFUSED + 4 * 2, Time(6, 0)) == Range(3, 3)


@pytest.mark.parametrize("scrubber, entry, taken, quarantine_allowed", [
    (True, 0, False, False),
    (True, 1, False, False),
    (True, 2, False, True),
    (True, 0, True, True),
    (False, 1, False, False),
])
def test_prefetched_link_word(scrubber, entry, taken, quarantine_allowed):
    # after the sweep at reset the prefetch of every bank holds entries 0 and 1 until a record is placed
    model = KhbModel(scrubber=scrubber)
    model.ready(Time(0, 0))
    if taken:
        model.send(Time(1, 0), 4, record(1, 1))
        assert model.take(Time(1, 0), 4).decision == Decision.ADMIT
    model.upset(Time(2, 0), "link2", entry, [0, 1])
    model.bank_quarantined(Time(3, 0), 2, since=Time(2, 1))
    assert (model.errors == []) == quarantine_allowed
    expected = Range(0, 0xFFFF) if scrubber or quarantine_allowed else Range(0, 0)
    assert model.counter(ADDRESS_UNCORRECTABLE + 4 * 6, Time(4, 0)) == expected


def test_miscorrected_list_word_counts_corrected_and_may_quarantine():
    model = fresh(latency=20)
    model.send(Time(10, 0), 1, record(1, 10))
    assert model.take(Time(10, 0), 1).decision == Decision.ADMIT
    model.upset(Time(10, 3), "list2", 10, [0, 1, 32], miscorrected=True)
    model.send(Time(10, 4), 1, record(2, 10))
    assert model.take(Time(10, 4), 1).decision == Decision.ADMIT
    assert model.counter(ADDRESS_CORRECTED + 4 * 8, Time(12, 0)) == Range(0, 0xFFFF)
    assert model.counter(ADDRESS_UNCORRECTABLE + 4 * 8, Time(12, 0)) == Range(0, 0)
    assert model.bank_quarantined(Time(12, 0), 2, since=Time(11, 0)) == []
    assert model.errors == []


# free-list registers of a bank

def test_free_list_register_double_error_quarantines_at_once():
    # deposit at the end of cycle 83, first read in 83 or 84, quarantined by cycle 87 at the latest
    model = fresh(latency=20)
    model.upset(Time(10, 3), "free_head2", 0, [13, 14])
    assert model.quarantine_due(2) == 87
    assert model.counter(ADDRESS_UNCORRECTABLE + 4 * 11, Time(10, 3)) == Range(0, 1)
    assert model.counter(ADDRESS_UNCORRECTABLE + 4 * 11, Time(11, 5)) == Range(1, 1)
    assert model.counter(ADDRESS_CORRECTED + 4 * 11, Time(11, 5)) == Range(0, 0)
    assert model.apb_read(86, ADDRESS_STATUS) == frozenset({0x01, 0x41})
    assert model.apb_read(88, ADDRESS_STATUS) == frozenset({0x41})
    assert model.bank_quarantined(Time(11, 0), 2, since=Time(10, 4)) == []
    assert model.quarantine_due(2) is None
    assert model.errors == []


def test_late_free_list_quarantine_is_reported():
    model = fresh(latency=20)
    model.upset(Time(10, 3), "free_count1", 0, [0, 1])
    model.bank_quarantined(Time(12, 0), 1, since=Time(11, 0))
    assert len(model.errors) == 1 and "due by" in model.errors[0]


def test_undetected_free_count_needs_the_audit():
    # interval 0: two passes of 512 steps at one step per crossing, 8,192 cycles after the deposit in cycle 80
    model = KhbModel(scrubber=True)
    model.ready(Time(0, 0))
    model.upset(Time(10, 0), "free_count3", 0, [3, 11, 12, 13], undetected=True)
    assert model.quarantine_due(3) == 80 + 8192
    model.bank_quarantined(Time(100, 0), 3, since=Time(99, 0))
    for address in (ADDRESS_CORRECTED, ADDRESS_UNCORRECTABLE):
        assert model.counter(address + 4 * 11, Time(101, 0)) == Range(0, 0)
    assert model.errors == []


def test_undetected_free_count_shows_in_status_by_its_due():
    model = KhbModel(scrubber=True)
    model.ready(Time(0, 0))
    model.upset(Time(10, 0), "free_count3", 0, [3, 11, 12, 13], undetected=True)
    assert model.apb_read(8272, ADDRESS_STATUS) == frozenset({0x01, 0x81})
    assert model.apb_read(8273, ADDRESS_STATUS) == frozenset({0x81})


def test_undetected_free_count_missed_by_the_audit_is_reported():
    model = KhbModel(scrubber=True)
    model.ready(Time(0, 0))
    model.upset(Time(10, 0), "free_count3", 0, [3, 11, 12, 13], undetected=True)
    errors = model.finish(Time(1100, 0))
    assert len(errors) == 1 and "not quarantined" in errors[0]


def test_undetected_free_count_without_scrubber_quarantines_nothing():
    model = fresh(latency=20)
    model.upset(Time(10, 0), "free_count3", 0, [3, 11, 12, 13], undetected=True)
    assert model.quarantine_due(3) is None
    model.bank_quarantined(Time(20, 0), 3, since=Time(19, 0))
    assert len(model.errors) == 1 and "no uncorrectable word" in model.errors[0]


# usage counter upsets

BOTH_WORDS = ("usage0", "usage_twin0")


def usage_model(scrubber, passes=None, words=BOTH_WORDS):
    # column 0 holds 10 entries and column 1 holds 70 when bits 11 and 12 of the usage of column 0 flip in
    # cycle 240, so a column that loses both words reads 6,154 and the recount puts 6,090 + 6 in the shared count
    model = KhbModel(scrubber=scrubber)
    assert model.apb_write(Time(0, 0), ADDRESS_LATENCY, 500) is False
    model.ready(Time(0, 0))
    if passes is not None:
        model.monitor_index_passes()
    assert fill(model, 0, 10)[0] == [Decision.ADMIT] * 10
    assert fill(model, 1, 70, first_crossing=3)[0] == [Decision.ADMIT] * 70
    for end in passes or ():
        model.index_pass_ended(end)
    for word in words:
        model.upset(Time(30, 0), word, 0, [11, 12])
    return model


def probe_takes(model):
    takes = []
    for phase, column in enumerate((0, 1, 2)):
        model.send(Time(40, phase), column, record(phase + 1, 40))
        takes.append(model.take(Time(40, phase), column))
    return takes


@pytest.mark.parametrize("scrubber", [False, True])
def test_usage_upset_in_both_words_refuses_at_the_stored_value(scrubber):
    model = usage_model(scrubber, passes=[] if scrubber else None)
    assert model.counter(ADDRESS_UNCORRECTABLE + 4 * 11, Time(32, 0)) == Range(2, 2)
    assert [take.reasons for take in probe_takes(model)] == [("quota", "quota"), ("pool", "pool"), ()]


@pytest.mark.parametrize("scrubber", [False, True])
@pytest.mark.parametrize("word", BOTH_WORDS)
def test_usage_upset_in_one_word_keeps_the_usage(scrubber, word):
    model = usage_model(scrubber, passes=[] if scrubber else None, words=(word,))
    assert model.counter(ADDRESS_UNCORRECTABLE + 4 * 11, Time(32, 0)) == Range(1, 1)
    takes = probe_takes(model)
    assert [take.decision for take in takes] == [Decision.ADMIT] * 3
    assert model.usage_reloaded_by() is None
    assert model.held_entries(Time(41, 0)) == Range(83, 83)


def test_usage_upset_in_one_word_refuses_above_reserve_during_the_recount():
    # first read uncorrectable in cycle 240 or 241, so the recount ends in 256 or 257
    model = usage_model(False, words=("usage_twin0",))
    decisions = []
    for time in (Time(30, 1), Time(31, 7), Time(32, 1)):
        model.send(time, 1, record(7, time.crossing))
        decisions.append(model.take(time, 1).decision)
    assert decisions == [Decision.REFUSE, Decision.EITHER, Decision.ADMIT]


def test_usage_words_of_two_columns_keep_their_usage():
    model = usage_model(False, words=("usage0",))
    model.upset(Time(30, 0), "usage_twin1", 0, [11, 12])
    assert model.counter(ADDRESS_UNCORRECTABLE + 4 * 11, Time(32, 0)) == Range(2, 2)
    assert [take.decision for take in probe_takes(model)] == [Decision.ADMIT] * 3


@pytest.mark.parametrize("bits, address", [([4], ADDRESS_CORRECTED), ([4, 5], ADDRESS_UNCORRECTABLE)])
def test_state_words_of_one_cycle_count_one_each(bits, address):
    model = usage_model(False, words=())
    for word in ("usage3", "usage_twin7", "shared_twin", "free_head1", "free_head2"):
        model.upset(Time(30, 0), word, 0, bits)
    assert model.counter(address + 4 * 11, Time(30, 0)) == Range(0, 5)
    assert model.counter(address + 4 * 11, Time(32, 0)) == Range(5, 5)


def test_shared_twin_upset_recounts_like_the_first_word():
    model = usage_model(False, words=())
    model.upset(Time(30, 0), "shared_twin", 0, [0, 1])
    assert model.counter(ADDRESS_UNCORRECTABLE + 4 * 11, Time(32, 0)) == Range(1, 1)
    model.send(Time(30, 2), 1, record(7, 30))
    assert model.take(Time(30, 2), 1).decision == Decision.REFUSE
    assert [take.decision for take in probe_takes(model)] == [Decision.ADMIT] * 3


def test_usage_upset_in_both_words_takes_the_first_word():
    # the twin word reads a value that is too low, and the first word one that is too high
    model = usage_model(False, words=())
    model.upset(Time(30, 0), "usage_twin0", 0, [1, 3])
    model.upset(Time(30, 0), "usage0", 0, [11, 12])
    assert [take.reasons for take in probe_takes(model)] == [("quota", "quota"), ("pool", "pool"), ()]


def test_usage_words_one_cycle_apart_are_not_modelled():
    model = usage_model(False, words=("usage0",))
    with pytest.raises(ValueError):
        model.upset(Time(30, 1), "usage_twin0", 0, [11, 12])


def test_usage_upset_reloaded_within_two_passes():
    # passes end in cycles 120, 700 and 1300, so the reload comes from 701 and by 1300 + 48
    model = usage_model(True, passes=[120])
    decisions = []
    for time, end in ((Time(80, 0), None), (Time(88, 1), 700), (Time(170, 1), 1300)):
        if end is not None:
            model.index_pass_ended(end)
        model.send(time, 0, record(4, time.crossing))
        decisions.append(model.take(time, 0).decision)
    assert decisions == [Decision.REFUSE, Decision.EITHER, Decision.ADMIT]
    assert model.usage_reloaded_by() == 1348


def test_usage_upset_lowering_the_count_is_not_modelled():
    model = fresh(latency=500)
    fill(model, 0, 10)
    model.upset(Time(20, 0), "usage0", 0, [1, 3])
    with pytest.raises(ValueError):
        model.upset(Time(20, 0), "usage_twin0", 0, [1, 3])
