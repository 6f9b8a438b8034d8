import random
import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
for path in (HERE, HERE.parent / "model"):
    if str(path) not in sys.path:
        sys.path.insert(0, str(path))

from cluster_scoreboard import difference, record_problems  # noqa: E402
from cluster_stimulus import EventSource, clustered_hits, event_words, random_hit  # noqa: E402
from cluster_unpack import split_events, unpack_event  # noqa: E402
from khb_cluster_model import EVENT_CHANNEL, Word, run_stream  # noqa: E402


def random_stream(seed, events=40):
    rng = random.Random(seed)
    source = EventSource(rng, window=rng.randint(1, 4))
    words = []
    for _ in range(events):
        size = rng.choice((0, 1, 5, 30, 63, 64, 65, 130, 256))

        def build(crossing, window, size=size):
            records = clustered_hits(rng, size, crossing, window)
            for index in range(len(records)):
                if rng.random() < 0.05:
                    records[index] = random_hit(rng, rng.randrange(16), rng.randrange(2048), crossing, True)
                elif rng.random() < 0.05:
                    records[index] = random_hit(rng, rng.randrange(16), rng.randrange(2048), crossing + window)
            return records

        words += source.event(build=build)
    return run_stream([Word(EVENT_CHANNEL, word) for word in words])


@pytest.mark.parametrize("seed", range(6))
def test_unpacker_recovers_model_output(seed):
    result = random_stream(seed)
    assert record_problems(result.events, result.event_words) == []
    events, problems = split_events(result.event_words)
    assert problems == []
    assert [len(unpack_event(event).fields) for event in events] == [event.announced for event in result.events]


def test_corrupted_tot_is_found():
    result = random_stream(11, events=6)
    words = list(result.event_words)
    index = next(position for position, word in enumerate(words) if word >> 62 == 0)
    for bit in range(62):
        corrupted = words[:index] + [words[index] ^ 1 << bit] + words[index + 1 :]
        assert record_problems(result.events, corrupted), f"flip of payload bit {bit} not found"


def test_missing_payload_word_is_found():
    rng = random.Random(3)
    words = event_words(1, 10, 4, clustered_hits(rng, 40, 10, 4))
    result = run_stream([Word(EVENT_CHANNEL, word) for word in words])
    assert record_problems(result.events, result.event_words[:-1])
    assert difference("event", result.event_words, result.event_words[:-1])
