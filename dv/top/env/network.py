"""Seeded network between two instances"""

import heapq
from dataclasses import dataclass

CYCLE_NS = 2.5


@dataclass
class Impairments:
    delay_ns: tuple = (100, 1000)
    drop: float = 0.0
    duplicate: float = 0.0
    ack_burst: float = 0.0
    ack_burst_length: tuple = (2, 4)


class Network:
    """Delays every packet by a random time, so packets overtake each other.

    Drops, duplicates and bursts of lost ACKs are off unless the impairments ask for them.
    A test can also set shape(source, packet), which returns None for the usual treatment
    or a list of delays in ns, one per copy to deliver (an empty list drops the packet).
    """

    def __init__(self, loop, rng, impairments=None, peers=("a", "b")):
        self.loop = loop
        self.rng = rng
        self.impairments = impairments or Impairments()
        self.peers = peers
        self.queues = {name: [] for name in peers}
        self.sequence = 0
        self.ack_burst_left = {name: 0 for name in peers}
        self.sent = 0
        self.dropped = 0
        self.duplicated = 0
        self.shape = None
        self.history = []

    def other(self, name):
        return self.peers[1] if name == self.peers[0] else self.peers[0]

    def send(self, source, packet):
        self.sent += 1
        if self.shape is not None:
            delays = self.shape(source, packet)
            if delays is not None:
                self.deliver(source, packet, delays)
                return
        imp = self.impairments
        if packet.is_ack() and imp.ack_burst:
            if self.ack_burst_left[source] == 0 and self.rng.random() < imp.ack_burst:
                self.ack_burst_left[source] = self.rng.randint(*imp.ack_burst_length)
            if self.ack_burst_left[source]:
                self.ack_burst_left[source] -= 1
                self.deliver(source, packet, [])
                return
        if imp.drop and self.rng.random() < imp.drop:
            self.deliver(source, packet, [])
            return
        copies = 1
        if imp.duplicate and self.rng.random() < imp.duplicate:
            copies = 2
        self.deliver(source, packet, [self.rng.uniform(*imp.delay_ns) for _ in range(copies)])

    def deliver(self, source, packet, delays):
        self.history.append((self.loop.cycle, source, packet, len(delays)))
        if not delays:
            self.dropped += 1
        self.duplicated += max(0, len(delays) - 1)
        for delay in delays:
            due = self.loop.cycle + max(1, int(delay / CYCLE_NS))
            self.sequence += 1
            heapq.heappush(self.queues[self.other(source)], (due, self.sequence, source, packet))

    def pop_due(self, destination, cycle):
        queue = self.queues[destination]
        if queue and queue[0][0] <= cycle:
            _, _, source, packet = heapq.heappop(queue)
            return source, packet
        return None

    def in_flight(self):
        return sum(len(queue) for queue in self.queues.values())


class Injector:
    """Packets that a test hands to one instance directly, in order."""

    def __init__(self, source="peer"):
        self.source = source
        self.queue = []
        self.sequence = 0

    def inject(self, packet, cycle=0):
        self.sequence += 1
        heapq.heappush(self.queue, (cycle, self.sequence, packet))

    def pop_due(self, destination, cycle):
        if self.queue and self.queue[0][0] <= cycle:
            _, _, packet = heapq.heappop(self.queue)
            return self.source, packet
        return None

    def in_flight(self):
        return len(self.queue)
