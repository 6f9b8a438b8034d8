from cluster_unpack import (
    TYPE_RECORD,
    bits,
    exact_records,
    input_record_keys,
    output_record_keys,
    split_events,
    unpack_event,
)

TYPE_NAMES = ("RECORD", "HEADER", "SUMMARY", "SERVICE")


def describe(word):
    if word is None:
        return "nothing"
    return f"{TYPE_NAMES[bits(word, 63, 62)]} {word:016x}"


def common_prefix(expected, observed):
    length = 0
    for expected_word, observed_word in zip(expected, observed):
        if expected_word != observed_word:
            break
        length += 1
    return length


def event_position(words, index):
    headers = sum(1 for word in words[:index + 1] if bits(word, 63, 62) == 1)
    return f"event {headers - 1}" if headers else "before the first header"


def difference(name, expected, observed):
    index = common_prefix(expected, observed)
    if index == len(expected) == len(observed):
        return None
    expected_word = expected[index] if index < len(expected) else None
    observed_word = observed[index] if index < len(observed) else None
    return (
        f"{name} channel word {index} ({event_position(expected, index)}): expected {describe(expected_word)}, "
        f"seen {describe(observed_word)}; {len(expected)} words expected, {len(observed)} seen"
    )


def record_problems(events, observed_words):
    problems = []
    output_events, framing = split_events(observed_words)
    problems += framing
    for number, (event, output) in enumerate(zip(events, output_events)):
        taken = [record.word for record in event.records]
        if output.header != event.header:
            problems.append(f"event {number}: header {output.header:016x}, expected {event.header:016x}")
            continue
        if not event.compressed:
            seen = [word & ~(1 << 61) for word in output.payload]
            if sorted(seen) != sorted(word & ~(1 << 61) for word in taken):
                problems.append(f"event {number}: bypassed record words differ from the records taken")
            continue
        unpacked = unpack_event(output)
        problems += [f"event {number}: {problem}" for problem in unpacked.problems]
        if output.record_count != len(unpacked.fields) and not unpacked.problems:
            problems.append(f"event {number}: {len(unpacked.fields)} fields for a count of {output.record_count}")
        lost = input_record_keys(taken) - output_record_keys(unpacked)
        extra = output_record_keys(unpacked) - input_record_keys(taken)
        if lost or extra:
            problems.append(f"event {number}: records lost {sorted(lost.elements())[:4]}, "
                            f"records not sent {sorted(extra.elements())[:4]}")
        wrong_raw = exact_records(raw_word(record) for record in unpacked.raw) - exact_records(taken)
        if wrong_raw:
            problems.append(f"event {number}: raw fields that match no input record {sorted(wrong_raw)[:4]}")
        announced = bits(event.summary, 24, 16) if event.summary is not None else 0
        if unpacked.empty != announced - len(taken):
            problems.append(
                f"event {number}: {unpacked.empty} empty fields for {announced - len(taken)} records that never came"
            )
        if any(field["error"] for field in unpacked.fields) and not any(record.parity_error for record in event.records):
            problems.append(f"event {number}: field error bit with no failed input word")
    if len(output_events) < len(events):
        problems.append(f"{len(output_events)} events on the output, {len(events)} closed at the input")
    return problems


def raw_word(record):
    column, uncorrectable, value = record
    return TYPE_RECORD << 62 | int(uncorrectable) << 61 | column << 57 | value
