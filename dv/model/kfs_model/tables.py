from . import regs

PFB_ROW_SLOTS = 16


class Windows:
    """The four table windows as the host sees them: index registers, the PFB
    coefficient RAM behind its staging register, the gain table and the delay
    curve."""

    def __init__(self, points):
        self.points = points
        self.ram = {'pfb': {}, 'fb': {}, 'curve': {}}
        self.reset()

    def reset(self):
        # the RAMs keep their contents, the staging register is undefined
        self.index = {table: 0 for table in regs.TABLES}
        self.staging = [None] * PFB_ROW_SLOTS

    def set_index(self, table, value):
        self.index[table] = value & regs.TABLE_INDEX_MASK

    def refuses(self, table, write):
        """Refusal that depends on the index and table alone."""
        if table == 'histogram' and write:
            return True
        return self.index[table] >= regs.table_entries(table, self.points)

    def write(self, table, word):
        """An accepted write at the current index; the index moves on."""
        n = self.index[table]
        if table == 'pfb':
            self._stage(n, word & 0x3FFFF)
        elif table == 'fb':
            self.ram['fb'][n] = word & 0x00FF7FFF
        elif table == 'curve':
            self.ram['curve'][n] = word & 0xFFFF
        self._advance(table)

    def read(self, table):
        """Read data of an accepted read at the current index, None where the
        model does not know it; the index moves on."""
        n = self.index[table]
        value = None
        if table == 'pfb':
            stored = self.ram['pfb'].get(n)
            if stored is not None:
                value = (stored - (1 << 18) if stored >> 17 else stored) & 0xFFFFFFFF
        elif table in ('fb', 'curve'):
            value = self.ram[table].get(n)
        self._advance(table)
        return value

    def _advance(self, table):
        self.index[table] = (self.index[table] + 1) & regs.TABLE_INDEX_MASK

    def _stage(self, n, value):
        tap = int(n >= self.points)
        lane = n % 8
        self.staging[8 * tap + lane] = value
        if tap == 0 or lane != 7:
            return

        # tap 1 lane 7 writes the whole staging register to its row
        row = (n - self.points) // 8
        for lane in range(8):
            self.ram['pfb'][8 * row + lane] = self.staging[lane]
            self.ram['pfb'][self.points + 8 * row + lane] = self.staging[8 + lane]
