# Node-budget ledger

ROB_DEPTH = 128
CAP_MAX = 65535


class Ledger:
    """Caps of one job's vectors in input order."""

    def __init__(self, base_budget, credit_limit, depth=ROB_DEPTH):
        self.base_budget = base_budget
        self.credit_limit = credit_limit
        self.depth = depth
        self.pool = 0
        self.unused = []

    def cap(self, vector):
        """Cap of `vector`; every earlier vector must have been finished."""
        if vector != len(self.unused):
            raise ValueError("ledger vectors must be taken in order")
        added = self.unused[vector - self.depth] if vector >= self.depth else 0
        available = self.pool + added
        grant = min(available, self.credit_limit)
        self.pool = available - grant
        self._cap = min(self.base_budget + grant, CAP_MAX)
        return self._cap

    def finish(self, nodes):
        """Record the nodes used by the vector whose cap was taken last."""
        unused = self._cap - nodes if nodes <= self._cap else 0
        self.unused.append(unused)
        return unused
