import tree_ref as ref


class NextKey:
    """Drives a level's next-cycle key inputs one call ahead of its address stage."""

    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.announced = None

    def clear(self):
        self.dut.i_next_key_valid.value = 0
        self.dut.i_next_bad_key.value = 0
        self.dut.i_next_pointer.value = 0
        self.announced = None

    def random_pointer(self):
        return ref.pointer(self.rng.randrange(16), self.rng.getrandbits(16), self.rng.randrange(16))

    def announce(self, key, pointer, valid, bad_key, error):
        """Puts this call's key on the next-cycle inputs and returns the one
        announced by the previous call, which takes the address stage now."""
        if key is None:
            key = ref.random_key(self.rng)
            valid = False
        if pointer is None:
            pointer = self.random_pointer()
        if error:
            pointer = ref.pointer(ref.LEVEL_NONE)
        self.dut.i_next_key_valid.value = int(valid)
        self.dut.i_next_bad_key.value = int(bad_key)
        self.dut.i_next_pointer.value = ref.pack(ref.POINTER, pointer)
        current = self.announced
        self.announced = (key, pointer, valid, bad_key, error)
        if current is None:
            return (ref.random_key(self.rng), ref.pointer(ref.LEVEL_NONE), False, False, False)
        return current
