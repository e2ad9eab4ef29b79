"""Reference model of the ordering queue, written from its rules."""

from collections import deque

LANES = 2


class OrderQueueModel:
    """Per-list FIFOs of parked events, lane shares and list life cycle."""

    def __init__(self, lists, entries, reserve):
        self.lists = lists
        self.entries = entries
        self.reserve = reserve
        self.shared = entries - 2 * reserve
        self.reset()

    def reset(self):
        self.live = [False] * self.lists
        self.go = [False] * self.lists
        self.queue = [deque() for _ in range(self.lists)]
        self.pending = [0] * LANES
        self.appended = 0
        self.replayed = 0

    # A lane may always append while its own events, or the shared part, leave room.
    # The design may release entries earlier than the model, never later.
    def share_guaranteed(self, lane):
        over = sum(max(0, count - self.reserve) for count in self.pending)
        return self.pending[lane] < self.reserve or over < self.shared

    def total_pending(self):
        return sum(self.pending)

    def idle_lists(self):
        return [index for index in range(self.lists) if not self.live[index]]

    def live_lists(self):
        return [index for index in range(self.lists) if self.live[index]]

    def append(self, lst, lane, payload, new):
        if new:
            assert not self.live[lst], f"list {lst} started twice"
            self.live[lst] = True
        else:
            assert self.live[lst], f"append to idle list {lst}"
        self.queue[lst].append((lane, payload))
        self.pending[lane] += 1
        self.appended += 1

    def start(self, lst):
        assert self.live[lst] and not self.go[lst]
        self.go[lst] = True

    def expected_done(self, appended_list):
        """Lists that drain this cycle, judged on the state before this cycle's transfers."""
        done = 0
        for index in range(self.lists):
            if self.go[index] and not self.queue[index] and index != appended_list:
                done |= 1 << index
        return done

    def retire(self, lst):
        self.live[lst] = False
        self.go[lst] = False

    def accept(self, stream, lst, payload):
        """One replayed event taken by a lane; it must be the head of its list."""
        assert 0 <= lst < self.lists, f"replayed event names list {lst}"
        assert self.go[lst], f"list {lst} replayed before its fill was installed"
        assert self.queue[lst], f"list {lst} replayed an event that was never parked"
        lane, expected = self.queue[lst][0]
        assert lane == stream, f"list {lst} event of lane {lane} came out on stream {stream}"
        assert payload == expected, (
            f"list {lst} out of order: got {payload:#x}, expected {expected:#x}")
        self.queue[lst].popleft()
        self.pending[lane] -= 1
        self.replayed += 1
