# =============================================================================
# queue_model.py
# Cycle model of a bounded queue with a registered ready
# =============================================================================

from collections import deque


class QueueModel:
    """Occupancy, order and ready of a queue that accepts only below capacity.

    Ready is a flop computed from the next occupancy, and it is low in reset
    and in the cycle after it.
    """

    def __init__(self, capacity):
        self.capacity = capacity
        self.reset()

    def reset(self):
        self.items = deque()
        self.ready = False

    def step(self, push_valid, push_data, pop_ready, flush=False):
        """Advance one edge. Return the pushed and popped items, if any."""
        push = push_valid and self.ready
        pop = bool(self.items) and pop_ready
        popped = self.items[0] if pop else None
        if flush:
            self.items.clear()
        else:
            if pop:
                self.items.popleft()
            if push:
                self.items.append(push_data)
        self.ready = len(self.items) < self.capacity
        return (push_data if push else None), popped
