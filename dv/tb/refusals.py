import cocotb

ADDRESS_REFUSED = 0x080


class RefusalPoller:
    """Reads REFUSED[c] back to back while traffic runs.

    Every read is compared with the model by the environment. A read whose
    first access cycle is three or four cycles after a take may or may not
    include it, so some reads are checked against a range of two values.
    """

    def __init__(self, env, column):
        self.env = env
        self.address = ADDRESS_REFUSED + 4 * column
        self.reads = 0
        self.exact = 0
        self.running = False

    def start(self):
        self.running = True
        cocotb.start_soon(self._poll())

    def stop(self):
        self.running = False

    async def _poll(self):
        env = self.env
        while self.running:
            access = await env.read(self.address)
            if access.complete_cycle is None or env.model is None:
                return
            self.reads += 1
            if env.model.counter(self.address, env.now(access.value_cycle)).exact:
                self.exact += 1
