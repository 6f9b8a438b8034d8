from collections import deque

from khb_cluster_model import EVENT_CHANNEL, SERVICE_CHANNEL, CreditError, Dropped, Fall, Word

CHANNELS = (EVENT_CHANNEL, SERVICE_CHANNEL)
BUFFER_WORDS = 8


class LinkError(AssertionError):
    pass


# hit buffer side of the input link
class Sender:
    def __init__(self, items):
        self.items = items
        self.queues = {channel: deque() for channel in CHANNELS}
        self.credits = [0, 0]
        self.ready_wanted = False
        self.ready_now = False
        self.sent = [0, 0]
        self.credits_seen = [0, 0]
        self.zero_credit_cycles = [0, 0]
        self.rise_cycle = None
        self.credit_cycles = {channel: [] for channel in CHANNELS}
        self.pulses = []
        self.next_channel = EVENT_CHANNEL
        self.drive_valid = 0
        self.drive_channel = 0
        self.drive_data = 0

        # a sender outside the compressor's reset keeps in_ready high through it. One that also keeps
        # its credits breaks the protocol, and its own count then parts from the compressor's count.
        self.outside_reset = False
        self.keep_credits = False
        self.link_credits = [0, 0]
        self.reset_before = False

    def queue(self, channel, words, forced=False, hold=0):
        for word in words:
            self.queues[channel].append((word, forced, hold))

    @property
    def idle(self):
        return not self.queues[EVENT_CHANNEL] and not self.queues[SERVICE_CHANNEL]

    def clear(self):
        for queue in self.queues.values():
            queue.clear()
        self._restart()

    def _restart(self):
        self.credits = [0, 0]
        self.link_credits = [0, 0]
        self.sent = [0, 0]
        self.credits_seen = [0, 0]

    def uncertain(self, channel, slack=0):
        # words sent whose pop the credits seen so far do not prove
        proven = max(0, self.credits_seen[channel] - BUFFER_WORDS - slack)
        return max(0, self.sent[channel] - proven)

    def observe(self, cycle, in_reset, credit):
        if not in_reset:
            self.pulses += [(cycle, channel, self.ready_now) for channel in CHANNELS if credit[channel]]
        if in_reset or not self.ready_now:
            self.link_credits = [0, 0]
            if not (self.keep_credits and self.ready_now):
                self.credits = [0, 0]
            return
        for channel in CHANNELS:
            if not credit[channel]:
                continue
            if cycle == self.rise_cycle:
                raise LinkError(f"cycle {cycle}: credit on channel {channel} in the first cycle with in_ready high")
            self.credits[channel] += 1
            self.link_credits[channel] += 1
            self.credits_seen[channel] += 1
            self.credit_cycles[channel].append(cycle)
            if self.link_credits[channel] > BUFFER_WORDS:
                held = self.link_credits[channel]
                raise LinkError(f"cycle {cycle}: sender holds {held} credits on channel {channel}")
        for channel in CHANNELS:
            self.zero_credit_cycles[channel] = 0 if self.credits[channel] else self.zero_credit_cycles[channel] + 1

    def drive(self, cycle, in_reset):
        ready = self.ready_wanted and (self.outside_reset or not in_reset)
        if self.ready_now and not ready and not in_reset:
            self.items.append(Fall(self.uncertain(EVENT_CHANNEL), self.uncertain(SERVICE_CHANNEL)))
        if not ready:
            self._restart()

        # with in_ready high through a reset the receiver starts again in the first cycle after it
        restarted = self.outside_reset and self.reset_before and not in_reset
        if ready and (not self.ready_now or restarted):
            self.rise_cycle = cycle
            kept = list(self.credits)
            self._restart()
            if restarted and self.keep_credits:
                self.credits = kept
        self.reset_before = in_reset
        self.ready_now = ready
        self.drive_valid = 0
        if not ready or (in_reset and not self.keep_credits):
            return
        for channel in (self.next_channel, 1 - self.next_channel):
            queue = self.queues[channel]
            if not queue:
                continue
            word, forced, hold = queue[0]
            if forced:
                at_rise = hold == 0 and self.rise_cycle == cycle
                held = hold > 0 and self.credits[channel] == 0 and self.zero_credit_cycles[channel] >= hold
                if not (at_rise or held):
                    continue
                self.items.append(Dropped(channel, word, counted=True))
            elif self.credits[channel] > 0:
                self.credits[channel] -= 1
                if in_reset or not self.link_credits[channel]:
                    # only a sender that kept its credits through a reset gets here
                    self.items.append(Dropped(channel, word, counted=not in_reset))
                else:
                    self.link_credits[channel] -= 1
                    self.sent[channel] += 1
                    self.items.append(Word(channel, word))
            else:
                continue
            queue.popleft()
            self.drive_valid = 1
            self.drive_channel = channel
            self.drive_data = word
            self.next_channel = 1 - channel
            return


# serializer side of the output link
class Receiver:
    def __init__(self, items, rng):
        self.items = items
        self.rng = rng
        self.policy = {channel: ("free", 1.0) for channel in CHANNELS}
        self.words = {channel: [] for channel in CHANNELS}
        self.word_cycles = {channel: [] for channel in CHANNELS}
        self.extra = [0, 0]
        self.drive_credit = [0, 0]
        self._reset_link()

    def _reset_link(self):
        self.buffers = {channel: deque() for channel in CHANNELS}
        self.owed = [BUFFER_WORDS, BUFFER_WORDS]
        self.counter = [0, 0]

    def set_policy(self, channel, policy, probability=0.5):
        if policy not in ("free", "starved", "random"):
            raise ValueError(f"unknown receiver policy {policy}")
        self.policy[channel] = (policy, probability)

    def settled(self):
        for channel in CHANNELS:
            if self.extra[channel] or self.buffers[channel]:
                return False
            if self.owed[channel] and self.policy[channel][0] != "starved":
                return False
        return True

    def return_extra(self, channel, count=1):
        self.extra[channel] += count

    def observe(self, cycle, in_reset, ready, valid, channel, data):
        if in_reset or not ready:
            if valid:
                raise LinkError(f"cycle {cycle}: out_valid while ready is low or in reset")
            self._reset_link()
            return

        # the credit counter of the compressor as the output link rules keep it
        sent = [int(valid and channel == index) for index in CHANNELS]
        for index in CHANNELS:
            if sent[index] and self.counter[index] == 0:
                raise LinkError(f"cycle {cycle}: word on channel {index} with no credit returned for it")
            self.counter[index] += self.drive_credit[index] - sent[index]
            if self.counter[index] > BUFFER_WORDS:
                self.counter[index] = BUFFER_WORDS
                self.items.append(CreditError(index))
        if valid:
            if len(self.buffers[channel]) == BUFFER_WORDS:
                raise LinkError(f"cycle {cycle}: word on channel {channel} overflows the receiver buffer")
            self.buffers[channel].append(data)
            self.words[channel].append(data)
            self.word_cycles[channel].append(cycle)

    def drive(self, ready):
        for channel in CHANNELS:
            policy, probability = self.policy[channel]
            self.drive_credit[channel] = 0
            if not ready:
                continue
            if policy == "starved":
                continue
            if self.buffers[channel] and (policy == "free" or self.rng.random() < probability):
                self.buffers[channel].popleft()
                self.owed[channel] += 1
            if self.extra[channel]:
                self.extra[channel] -= 1
                self.drive_credit[channel] = 1
            elif self.owed[channel] and (policy == "free" or self.rng.random() < probability):
                self.owed[channel] -= 1
                self.drive_credit[channel] = 1


class ApbDriver:
    def __init__(self, items):
        self.items = items
        self.queue = deque()
        self.current = None
        self.phase = "idle"
        self.psel = 0
        self.penable = 0
        self.pwrite = 0
        self.paddr = 0
        self.pwdata = 0
        self.uncertain = None

    def submit(self, transfer):
        self.queue.append(transfer)

    @property
    def idle(self):
        return self.phase == "idle" and not self.queue

    def observe(self, cycle, pready, prdata, pslverr):
        if self.phase != "access" or not pready:
            return
        transfer = self.current
        transfer.cycle = cycle
        transfer.slverr = bool(pslverr)
        transfer.data = prdata if not transfer.write else transfer.data
        if transfer.write:
            transfer.item.slverr = transfer.slverr
            transfer.item.uncertain = self.uncertain(transfer.address) if self.uncertain else 0
            self.items.append(transfer.item)
        transfer.done.set()
        self.current = None
        self.phase = "idle"

    def drive(self):
        if self.phase == "setup":
            self.phase = "access"
            self.penable = 1
            return
        if self.phase == "access":
            return
        self.psel = 0
        self.penable = 0
        if not self.queue:
            return
        self.current = self.queue.popleft()
        self.phase = "setup"
        self.psel = 1
        self.pwrite = int(self.current.write)
        self.paddr = self.current.address
        self.pwdata = self.current.data if self.current.write else 0

