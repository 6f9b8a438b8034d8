import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent))

import khb_cluster_model as model  # noqa: E402
from khb_cluster_model import (  # noqa: E402
    CONTROL_ADDRESS,
    COUNTERS,
    EVENT_CHANNEL,
    SERVICE_CHANNEL,
    STATUS_ADDRESS,
    CreditError,
    Dropped,
    Fall,
    Word,
    Write,
    find_clusters,
    header_word,
    make_record,
    record_word,
    run_stream,
    service_word,
    summary_word,
)

HEADER_100 = header_word(tag=0x5A, crossing=100, window=2)


def event_items(header, records, count=None):
    count = len(records) if count is None else count
    words = [header, summary_word(header >> 54 & 0xFF, count)] + records
    return [Word(EVENT_CHANNEL, word) for word in words]


def plain_record(column, region, stamp=100, hit_map=0b0001, tots=(1, 0, 0, 0), uncorrectable=False):
    return record_word(make_record(region, hit_map, tots, stamp), column, uncorrectable)


# cluster rule


def test_no_records():
    assert find_clusters([]) == []


def test_single_record_is_seed():
    assert find_clusters([(7, 300, 0)]) == [(0, [])]


def test_full_window_in_mask_order():
    # members arrive in reverse mask order and come back sorted by bit
    positions = [(5, 100, 1), (6, 101, 1), (6, 100, 1), (6, 99, 1), (5, 101, 1), (5, 99, 1), (4, 101, 1)]
    positions += [(4, 100, 1), (4, 99, 1)]
    members = [(0, 8), (1, 7), (2, 6), (3, 5), (4, 4), (5, 3), (6, 2), (7, 1)]
    assert find_clusters(positions) == [(0, members)]


def test_corner_column_0_region_0():
    positions = [(0, 0, 0), (1, 0, 0), (0, 1, 0), (1, 1, 0)]
    assert find_clusters(positions) == [(0, [(4, 2), (6, 1), (7, 3)])]


def test_corner_column_15_region_2047():
    positions = [(15, 2047, 2), (14, 2046, 2), (14, 2047, 2), (15, 2046, 2)]
    assert find_clusters(positions) == [(0, [(0, 1), (1, 2), (3, 3)])]


def test_no_wrap_of_column_or_region():
    positions = [(15, 2047, 0), (0, 2047, 0), (15, 0, 0), (0, 0, 0)]
    assert find_clusters(positions) == [(0, []), (1, []), (2, []), (3, [])]


def test_duplicate_of_seed_is_new_seed():
    assert find_clusters([(3, 10, 0), (3, 10, 0)]) == [(0, []), (1, [])]


def test_duplicate_of_member_goes_to_next_seed_or_new_seed():
    positions = [(2, 10, 0), (4, 10, 0), (3, 10, 0), (3, 10, 0), (3, 10, 0)]
    assert find_clusters(positions) == [(0, [(6, 2)]), (1, [(1, 3)]), (4, [])]


def test_taken_member_position_of_neighbour_seed():
    # the third record sits on the seed of the second cluster and so seeds a third one
    positions = [(3, 10, 0), (4, 10, 0), (4, 10, 0)]
    assert find_clusters(positions) == [(0, [(6, 1)]), (2, [])]


def test_oldest_matching_seed_wins():
    positions = [(8, 50, 0), (10, 50, 0), (9, 51, 0)]
    assert find_clusters(positions) == [(0, [(7, 2)]), (1, [])]


def test_stamp_offsets_never_mix():
    positions = [(5, 5, 0), (5, 6, 1), (5, 6, 0), (5, 7, 1)]
    assert find_clusters(positions) == [(0, [(4, 2)]), (1, [(4, 3)])]


def test_neighbour_of_member_only_is_seed():
    assert find_clusters([(0, 0, 0), (1, 1, 0), (2, 2, 0)]) == [(0, [(7, 1)]), (2, [])]


# field layouts


def test_head_field_layout():
    value, width = model.head_field(
        offset=2, column=15, region=2047, mask=0xA5, hit_map=0b1010, tots=[1, 2, 3, 4]
    )
    assert (value, width) == (0x42AA5FFFF1, 40)


def test_head_field_error_and_no_hits():
    assert model.head_field(0, 0, 0, 0, 0, [9, 9, 9, 9], error=True) == (0x5, 32)


def test_member_field_layout():
    assert model.member_field(0b0001, [7, 9, 9, 9]) == (0x38A, 11)
    assert model.member_field(0b1111, [1, 2, 3, 4], error=True) == (0x4321 << 7 | 0xF << 3 | 0x6, 23)


def test_raw_field_layout():
    word = record_word(0x123456789A, column=9, uncorrectable=True)
    assert model.raw_field(word) == (0x123456789A9B, 48)
    assert model.raw_field(word, error=True) == (0x123456789A9F, 48)


def test_empty_field_layout():
    assert model.empty_field() == (0, 3)
    assert model.empty_field(error=True) == (4, 3)


def test_record_layout():
    record = make_record(region=0x4D2, hit_map=0b0110, tots=[1, 2, 3, 4], stamp=0x1FF)
    assert record == 0x4D2 << 29 | 0x6 << 25 | 0x4 << 21 | 0x3 << 17 | 0x2 << 13 | 0x1 << 9 | 0x1FF


# packing


def test_pack_nothing():
    assert model.pack_fields([]) == []


def test_pack_exactly_one_word():
    fields = [(0x3FFFFFFF, 30), (0x1, 32)]
    assert model.pack_fields(fields) == [0x1 << 30 | 0x3FFFFFFF]


def test_pack_one_bit_into_second_word():
    fields = [((1 << 62) - 1, 62), (1, 1)]
    assert model.pack_fields(fields) == [(1 << 62) - 1, 1]


def test_pack_field_across_boundary():
    first = 0xAAAAAAAAAAAA
    second = 0x5555DEADBEEF
    words = model.pack_fields([(first, 48), (second, 48)])
    low_part = second & ((1 << 14) - 1)
    assert words == [low_part << 48 | first, second >> 14]


def test_pack_padding_is_zero():
    assert model.pack_fields([(0x7, 3)]) == [0x7]


# events


def test_empty_event():
    summary = summary_word(0x5A, 0, truncated=0x8001)
    words = model.encode_event(HEADER_100, summary, []).words
    assert words == [HEADER_100, summary | 1 << 50]


def test_one_record_event():
    record = record_word(make_record(40, 0b0011, [5, 6, 0, 0], 101), column=3)
    words = model.encode_event(HEADER_100, summary_word(0x5A, 1), [record]).words
    head = 0x1 | 1 << 3 | 3 << 5 | 40 << 9 | 0 << 20 | 0x3 << 28 | 5 << 32 | 6 << 36
    assert words == [HEADER_100, summary_word(0x5A, 1) | 1 << 50, head]


def test_tot_of_pixel_without_hit_is_not_sent():
    record = record_word(make_record(40, 0b0100, [15, 15, 7, 15], 100), column=3)
    words = model.encode_event(HEADER_100, summary_word(0x5A, 1), [record]).words
    assert words[2] == 0x1 | 3 << 5 | 40 << 9 | 0x4 << 28 | 7 << 32


def test_stamp_offset_wraps_at_512():
    header = header_word(tag=1, crossing=510, window=4)
    inside = record_word(make_record(9, 1, [2, 0, 0, 0], 1), column=0)
    outside = record_word(make_record(9, 1, [2, 0, 0, 0], 509), column=0)
    encoded = model.encode_event(header, summary_word(1, 2), [inside, outside])
    head = 0x1 | 3 << 3 | 9 << 9 | 1 << 28 | 2 << 32
    raw = 0x3 | model.word_record(outside) << 8
    assert encoded.fields == [(head, 36), (raw, 48)]
    assert (encoded.clusters, encoded.raw_fields) == (1, 1)


def test_field_order_clusters_raw_overflow_empty():
    flagged = plain_record(2, 20, uncorrectable=True)
    seed = plain_record(0, 0)
    member = plain_record(1, 1, hit_map=0)
    far = [plain_record(column % 16, 100 + 3 * index) for index, column in enumerate(range(61))]
    neighbour = plain_record(0, 1, hit_map=0)
    records = [flagged, seed, member] + far + [neighbour]
    encoded = model.encode_event(HEADER_100, summary_word(0x5A, 66), records, cut=True)
    kinds = [value & 0x3 for value, _ in encoded.fields]
    assert kinds == [1, 2] + [1] * 61 + [3, 1, 0]
    assert encoded.fields[0][0] >> 20 & 0xFF == 0x80
    assert encoded.fields[-2][0] == 0x1 | 0 << 5 | 1 << 9
    assert encoded.fields[-1] == (0, 3)
    assert (encoded.clusters, encoded.raw_fields, encoded.overflow_records, encoded.empty_fields) == (63, 1, 1, 1)
    assert not encoded.summary_error


def test_cut_before_64_sets_summary_error():
    records = [plain_record(0, 4 * index) for index in range(10)]
    encoded = model.encode_event(HEADER_100, summary_word(0x5A, 20), records, cut=True)
    assert encoded.summary_error
    assert encoded.words[1] == summary_word(0x5A, 20) | 1 << 50 | 1 << 49
    assert encoded.fields[10:] == [(0, 3)] * 10


def test_cut_before_summary():
    encoded = model.encode_event(header_word(0xC3, 7, 1), None, [], cut=True)
    assert encoded.words == [header_word(0xC3, 7, 1), 2 << 62 | 0xC3 << 54 | 1 << 50 | 1 << 49]


def test_parity_failed_record_is_raw_with_error():
    record = plain_record(4, 4)
    encoded = model.encode_event(HEADER_100, summary_word(0x5A, 1), [model.Taken(record, parity_error=True)])
    assert encoded.fields == [(0x3 | 1 << 2 | 4 << 4 | model.word_record(record) << 8, 48)]
    assert encoded.summary_error


def test_payload_word_count():
    # 9 raw fields of 48 bits are 432 bits, which is 6.97 words
    records = [plain_record(0, 0x7FF, uncorrectable=True)] * 9
    words = model.encode_event(HEADER_100, summary_word(0x5A, 9), records).words
    assert len(words) == 2 + 7
    assert words[-1] >> 49 == 0x7FF
    assert all(word >> 62 == 0 for word in words[2:])


# stream


def test_stream_compressed_event_and_service():
    records = [plain_record(3, 3), plain_record(3, 4, hit_map=0)]
    items = event_items(HEADER_100, records) + [Word(SERVICE_CHANNEL, service_word(1, 0x10, 0xABCD))]
    result = run_stream(items)
    assert result.service_words == [service_word(1, 0x10, 0xABCD)]
    assert len(result.event_words) == 3
    counters = result.registers.counters
    assert (counters["EVENTS"], counters["RECORDS_IN"], counters["CLUSTERS"], counters["PAYLOAD_WORDS"]) == (1, 2, 1, 1)


@pytest.mark.parametrize(
    "words",
    [
        [plain_record(0, 0)],
        [HEADER_100, plain_record(0, 0), summary_word(0x5A, 0)],
        [HEADER_100, summary_word(0x5A, 0), plain_record(0, 0)],
        [summary_word(0x5A, 0)],
        [HEADER_100, summary_word(0x5A, 1), summary_word(0x5A, 1), plain_record(0, 0)],
        [service_word(2, 0, 0)],
    ],
    ids=["record_without_event", "record_before_summary", "record_past_count", "summary_without_header",
         "second_summary", "service_word_on_event_channel"],
)
def test_format_errors(words):
    result = run_stream([Word(EVENT_CHANNEL, word) for word in words])
    assert result.registers.counters["FORMAT_ERRORS"] == 1
    assert result.registers.status() & model.STATUS_FORMAT


def test_event_word_on_service_channel():
    result = run_stream([Word(SERVICE_CHANNEL, HEADER_100)])
    assert result.service_words == []
    assert result.registers.counters["FORMAT_ERRORS"] == 1


def test_header_cuts_event():
    items = event_items(HEADER_100, [plain_record(0, 0)], count=3) + event_items(header_word(0x5B, 104, 2), [])
    result = run_stream(items)
    assert result.registers.counters["FORMAT_ERRORS"] == 1
    assert result.registers.counters["EMPTY_FIELDS"] == 2
    assert result.registers.counters["EVENTS"] == 2
    assert result.event_words[1] == summary_word(0x5A, 3) | 1 << 50 | 1 << 49
    assert result.event_words[2] == 0x1 | 1 << 28 | 1 << 32
    assert len(result.event_words) == 5


def test_header_cut_after_64_keeps_summary():
    records = [plain_record(0, 4 * index) for index in range(64)]
    items = event_items(HEADER_100, records, count=70) + event_items(header_word(0x5B, 104, 2), [])
    result = run_stream(items)
    assert result.event_words[1] == summary_word(0x5A, 70) | 1 << 50
    assert result.registers.counters["EMPTY_FIELDS"] == 6


def test_fall_cuts_without_count():
    items = event_items(HEADER_100, [], count=2)[:1] + [Fall()]
    result = run_stream(items)
    assert result.registers.counters["FORMAT_ERRORS"] == 0
    assert result.event_words == [HEADER_100, 2 << 62 | 0x5A << 54 | 1 << 50 | 1 << 49]


def test_dropped_words():
    items = [Dropped(EVENT_CHANNEL, HEADER_100, counted=True), Dropped(SERVICE_CHANNEL, 0, counted=False)]
    result = run_stream(items)
    assert result.registers.counters["OVERFLOW_ERRORS"] == 1
    assert result.event_words == []


def test_bypass_passes_words():
    records = [plain_record(3, 3), plain_record(3, 4)]
    words = [HEADER_100, summary_word(0x5A, 2)] + records
    items = [Write(CONTROL_ADDRESS, 0)] + [Word(EVENT_CHANNEL, word) for word in words]
    result = run_stream(items)
    assert result.event_words == words
    assert result.registers.status() & (model.STATUS_COMPRESSED | model.STATUS_PENDING) == 0
    assert result.registers.counters["PAYLOAD_WORDS"] == 2


def test_bypass_parity_sets_uncorrectable():
    items = [Write(CONTROL_ADDRESS, 0)] + event_items(HEADER_100, [], count=1)
    items.append(Word(EVENT_CHANNEL, plain_record(1, 1), parity_error=True))
    result = run_stream(items)
    assert result.event_words[2] == plain_record(1, 1) | 1 << 61
    assert result.registers.counters["PARITY_ERRORS"] == 1


def test_mode_change_waits_for_header():
    result = run_stream([Write(CONTROL_ADDRESS, 0)])
    assert result.registers.status() & (model.STATUS_COMPRESSED | model.STATUS_PENDING) == (
        model.STATUS_COMPRESSED | model.STATUS_PENDING
    )


def test_service_parity_and_format():
    items = [Word(SERVICE_CHANNEL, service_word(1, 0, 1), parity_error=True), Word(SERVICE_CHANNEL, 0)]
    result = run_stream(items)
    assert result.service_words == []
    assert result.registers.counters["PARITY_ERRORS"] == 1
    assert result.registers.counters["FORMAT_ERRORS"] == 1


def test_credit_error_item():
    result = run_stream([CreditError(EVENT_CHANNEL)])
    assert result.registers.counters["CREDIT_ERRORS"] == 1
    assert result.registers.status() == model.STATUS_READY | model.STATUS_CREDIT | model.STATUS_STARTED | (
        model.STATUS_COMPRESSED
    )


def test_partial_output_of_long_event():
    records = [plain_record(0, 4 * index, uncorrectable=True) for index in range(66)]
    result = run_stream(event_items(HEADER_100, records, count=100))
    # 66 raw fields are 3168 bits, so 51 whole words have left
    assert len(result.event_words) == 2 + 51


# registers


def test_register_reads_after_reset():
    registers = model.Registers()
    assert registers.read(0x000) == (0x4B484301, False)
    assert registers.read(STATUS_ADDRESS) == (0x61, False)
    assert registers.read(CONTROL_ADDRESS) == (1, False)
    for address in COUNTERS.values():
        assert registers.read(address) == (0, False)
    for address in (0x00C, 0x03C, 0x070, 0xFFC):
        assert registers.read(address)[1]


def test_register_write_errors():
    registers = model.Registers()
    assert registers.write(0x000, 0)
    assert registers.write(CONTROL_ADDRESS, 2)
    assert registers.read(CONTROL_ADDRESS) == (1, False)
    assert registers.write(0x070, 0)
    assert not registers.write(CONTROL_ADDRESS, 0)
    assert not registers.write(COUNTERS["EVENTS"], 0x1234)


def test_counter_saturates_and_clears():
    registers = model.Registers()
    registers.count("RECORDS_IN", 70000)
    assert registers.read(COUNTERS["RECORDS_IN"]) == (0xFFFF, False)
    registers.write(COUNTERS["RECORDS_IN"], 5)
    assert registers.read(COUNTERS["RECORDS_IN"]) == (0, False)


def test_status_write_one_to_clear():
    result = run_stream([CreditError(0), Dropped(0, 0, True), Write(STATUS_ADDRESS, model.STATUS_CREDIT)])
    assert result.registers.status() & model.STATUS_STICKY == model.STATUS_OVERFLOW


# uncertain markers


def test_fall_readings():
    words = [HEADER_100, summary_word(0x5A, 2), plain_record(0, 0), plain_record(5, 5)]
    items = [Word(EVENT_CHANNEL, word) for word in words] + [Fall(uncertain_event=2)]
    outcomes = [run_stream(items).registers.counters["RECORDS_IN"] for _, items in model.candidates(items)]
    assert outcomes == [2, 1, 0]


def test_mode_write_readings():
    first = event_items(HEADER_100, [plain_record(0, 0)])
    second = event_items(header_word(0x5B, 104, 2), [plain_record(0, 0)])
    items = first + second + [Write(CONTROL_ADDRESS, 0, uncertain=3)]
    readings = [run_stream(resolved).events for _, resolved in model.candidates(items)]
    assert [[event.compressed for event in events] for events in readings] == [
        [True, True],
        [True, True],
        [True, True],
        [True, False],
    ]


def test_search_finds_fall_and_write_readings():
    first = event_items(HEADER_100, [plain_record(0, 0), plain_record(7, 7), plain_record(9, 9)])
    second = event_items(header_word(0x5B, 104, 2), [plain_record(1, 1)] * 3)
    service = [Word(SERVICE_CHANNEL, service_word(1, 0x10, number)) for number in range(3)]
    items = first[:3] + service + [Fall(uncertain_event=3, uncertain_service=2)] + second
    items += [Write(CONTROL_ADDRESS, 0, uncertain=4)] + event_items(header_word(0x5C, 108, 1), [plain_record(2, 2)])
    truth = ((2, 1), (4,))
    observed = run_stream(model._resolve(items, truth))
    reading = model.find_reading(items, observed.event_words, observed.service_words)
    assert reading.status == "match"
    assert (reading.result.event_words, reading.result.service_words) == (observed.event_words, observed.service_words)
    assert [event.compressed for event in reading.result.events] == [True, True, False]


def test_search_rejects_other_output():
    items = event_items(HEADER_100, [plain_record(0, 0)] * 4) + [Fall(uncertain_event=3)]
    observed = run_stream(items).event_words
    wrong = observed[:-1] + [observed[-1] ^ 1 << 40]
    assert model.find_reading(items, wrong, []).status == "differs"
    assert model.find_reading(items, observed[:2], [], exact=False).status == "match"
    assert model.find_reading(items, observed[:2], []).status == "differs"
