from cocotb.handle import GPIDiscovery, HierarchyObject

from upsets import CLEAN, code_of

NUM_BANKS = 4
BANK_DEPTH = 1024
MACRO_DEPTH = 256


# icarus keeps the flattened instance names as escaped identifiers, which cocotb takes for generate arrays, so the
# module handle is looked up and wrapped directly.
def instance(parent, name):
    handle = parent._handle.get_handle_by_name(f"\\{name} ", GPIDiscovery.AUTO)
    if handle is None:
        raise LookupError(f"{parent._path} has no instance {name}")
    return HierarchyObject(handle, f"{parent._path}.{name}")


class DataWords:
    """Words of the bank data RAMs, held in the fakeram_256x64 models of the netlist."""

    def __init__(self, dut):
        self.rows = []
        for bank in range(NUM_BANKS):
            unit = instance(dut, f"g_bank[{bank}].u_bank")
            self.rows.append([instance(unit, f"u_data_ram.g_macro.g_row[{row}].g_column[0].u_macro")["mem"]
                              for row in range(BANK_DEPTH // MACRO_DEPTH)])
        self.code = code_of("data0")

    def word(self, bank, entry):
        return self.rows[bank][entry // MACRO_DEPTH][entry % MACRO_DEPTH]

    def find(self, record):
        """Bank and entry of every word that holds ``record`` as a clean codeword."""
        found = []
        for bank in range(NUM_BANKS):
            for entry in range(BANK_DEPTH):
                value = self.word(bank, entry).value
                if not value.is_resolvable:
                    continue
                status, data, _ = self.code.decode(int(value))
                if status == CLEAN and data == record:
                    found.append((bank, entry))
        return found

    # the write lands at the end of the time step, so a second flip of the same word in one cycle would undo this one.
    def flip(self, bank, entry, bit):
        handle = self.word(bank, entry)
        handle.value = int(handle.value) ^ (1 << bit)
