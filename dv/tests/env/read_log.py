# Device READs kept aside from the op checks

from env.records import TcamOp


class ReadLog:
    """Keeps the device READs that the op checks drop from the op log.

    It wraps the device's read_ops(), so every READ that passes through it is
    kept here in bus order while the caller still gets every op.
    """

    def __init__(self, device):
        self.reads = []
        inner = device.read_ops

        def read_ops():
            ops = inner()
            self.reads += [op for op in ops if op.op == TcamOp.READ]
            return ops

        device.read_ops = read_ops

    def between(self, first, last):
        """READs on the bus from cycle first to cycle last, both included."""
        return [op for op in self.reads if first <= op.cycle <= last]
