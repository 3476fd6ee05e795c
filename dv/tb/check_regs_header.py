#!/usr/bin/env python3
"""Check the names, offsets, fields and reset values of the C register header against the tables of
the register map document. Exits 1 on any mismatch and on any table or row it cannot read."""

import re
import sys


class Mismatch(Exception):
    pass


def read_tables(path):
    """Every list-table of the document as (section, rows), each row a list of cell texts."""
    lines = open(path, encoding="utf-8").read().splitlines()
    tables = []
    section = ""
    i = 0
    while i < len(lines):
        line = lines[i]
        if i + 1 < len(lines) and re.fullmatch(r"[~=-]{3,}", lines[i + 1]) and line.strip():
            section = line.strip()
        if line.strip().startswith(".. list-table::"):
            caption = names(line)
            rows = []
            i += 1
            while i < len(lines) and (not lines[i].strip() or lines[i].startswith("   ")):
                text = lines[i]
                if re.match(r"^   \* - ", text):
                    rows.append([text[7:].strip()])
                elif re.match(r"^     - ", text) and rows:
                    rows[-1].append(text[7:].strip())
                elif text.startswith("       ") and rows:
                    rows[-1][-1] += " " + text.strip()
                i += 1
            tables.append((caption[0] if caption else section, rows[1:]))
            continue
        i += 1
    return tables


def read_header(path):
    """Object-like defines as integers, function-like ones as (parameter, expression)."""
    values = {}
    macros = {}
    for line in open(path, encoding="utf-8"):
        match = re.match(r"#define\s+(\w+)(\((\w+)\))?\s+(.+?)\s*$", line)
        if not match or match.group(1).endswith("_H"):
            continue
        name, parameter, body = match.group(1), match.group(3), match.group(4)
        body = re.sub(r"/\*.*?\*/", "", body)
        body = re.sub(r"\(unsigned\)", "", body)
        body = re.sub(r"\b(0x[0-9A-Fa-f]+|\d+)[uU]\b", r"\1", body)
        if not re.fullmatch(r"[\w\s()+*<>x]+", body):
            raise Mismatch(f"header: cannot read the value of {name}: {body}")
        if parameter:
            macros[name] = (parameter, body)
        else:
            values[name] = eval(body, {"__builtins__": {}}, {})
    return values, macros


def call(macros, name, argument):
    parameter, body = macros[name]
    return eval(body, {"__builtins__": {}}, {parameter: argument})


def names(cell):
    return re.findall(r"``(\w+)\*?``", cell)


def offsets(cell):
    return [int(x, 16) for x in re.findall(r"0x[0-9A-Fa-f]+", cell)]


def main():
    doc_path, header_path = sys.argv[1], sys.argv[2]
    errors = []
    checked = 0
    try:
        tables = read_tables(doc_path)
        values, macros = read_header(header_path)
    except (OSError, Mismatch) as error:
        print(f"KD-FAIL register header: {error}")
        return 1

    def table(section, index=0):
        found = [rows for name, rows in tables if name == section]
        if len(found) <= index or not found[index]:
            raise Mismatch(f"{doc_path}: no table {index} in section {section}")
        return found[index]

    def expect(name, value, where):
        nonlocal checked
        checked += 1
        if name not in values:
            errors.append(f"{where}: {name} is missing from the header")
        elif values[name] != value:
            errors.append(f"{where}: {name} is {values[name]:#x} in the header, {value:#x} in the document")

    try:
        register_map = table("Register map")
        counters = table("Counters and the snapshot bank")
        bank = {}
        for row in counters:
            for name, offset in zip(names(row[1]), offsets(row[0])):
                bank[name] = offset
        if len(bank) != 34:
            raise Mismatch(f"{doc_path}: {len(bank)} rows in the counter table, 34 expected")

        documented = set()
        for row in register_map:
            cells = offsets(row[0])
            listed = names(row[1])
            where = f"register map row {row[0]}"
            if not cells or not listed:
                raise Mismatch(f"{doc_path}: cannot read {where}")
            if len(cells) == 1 and len(listed) == 1:
                expect("KD_REG_" + listed[0], cells[0], where)
                documented.add("KD_REG_" + listed[0])
            elif listed == ["KEY0", "KEY7"] or listed == ["PRBS_ERR0", "PRBS_ERR19"]:
                macro = "KD_REG_KEY" if listed[0] == "KEY0" else "KD_REG_PRBS_ERR"
                count = int(re.sub(r"\D", "", listed[1])) + 1
                if macro not in macros:
                    errors.append(f"{where}: {macro}() is missing from the header")
                    continue
                for k in range(count):
                    checked += 1
                    if call(macros, macro, k) != cells[0] + 4 * k:
                        errors.append(f"{where}: {macro}({k}) is {call(macros, macro, k):#x}")
                if cells[0] + 4 * (count - 1) != cells[1]:
                    errors.append(f"{where}: the range does not hold {count} words")
                documented.add(macro)
            elif listed == ["CNT_"] or listed == ["TX_CTR0_LO", "RX_FLOOR1_HI"]:
                prefix_cnt = listed == ["CNT_"]
                group = {n: o for n, o in bank.items() if n.startswith("CNT_") == prefix_cnt}
                if min(group.values()) != cells[0] or max(group.values()) != cells[1]:
                    errors.append(f"{where}: the counter table spans {min(group.values()):#x} to "
                                  f"{max(group.values()):#x}")
                if sorted(group.values()) != list(range(cells[0], cells[1] + 4, 4)):
                    errors.append(f"{where}: the counter table leaves gaps in the range")
                for name, offset in group.items():
                    expect("KD_REG_" + name, offset, f"counter {name}")
                    documented.add("KD_REG_" + name)
            else:
                raise Mismatch(f"{doc_path}: cannot read {where} ({row[1]})")

        for name in sorted(set(values) | set(macros)):
            if name.startswith("KD_REG_") and name not in documented:
                errors.append(f"header: {name} names no register of the document")

        # reset and fixed values
        reset_names = {"ID": "KD_ID_VALUE", "VERSION": "KD_VERSION_VALUE", "CTRL": "KD_CTRL_RESET",
                       "LOF_THR": "KD_LOF_THR_RESET", "LOM_THR": "KD_LOM_THR_RESET",
                       "MISMATCH_LIMIT": "KD_MISMATCH_RESET"}
        for row in register_map:
            listed = names(row[1])
            if len(listed) == 1 and listed[0] in reset_names:
                expect(reset_names[listed[0]], int(row[3], 16), f"reset value of {listed[0]}")

        # fields: bit, or high:low with a mask and a shift
        def fields(rows, prefix, where, special=None):
            for row in rows:
                field = names(row[1])
                if len(field) != 1:
                    raise Mismatch(f"{doc_path}: cannot read the {where} field row {row}")
                field = field[0]
                if special and field in special:
                    special[field](row[0])
                    continue
                bits = [int(b) for b in row[0].split(":")]
                if len(bits) == 1:
                    expect(f"{prefix}{field}", 1 << bits[0], f"{where} field {field}")
                else:
                    high, low = bits
                    expect(f"{prefix}{field}_MASK", ((1 << (high - low + 1)) - 1) << low,
                           f"{where} field {field}")
                    expect(f"{prefix}{field}_SHIFT", low, f"{where} field {field}")

        def key_slot(bit):
            nonlocal checked
            checked += 1
            if "KD_CMD_KEY_SLOT" not in macros or call(macros, "KD_CMD_KEY_SLOT", 1) != 1 << int(bit):
                errors.append("CMD field KEY_SLOT: KD_CMD_KEY_SLOT(s) does not place s at bit " + bit)

        fields(table("CTRL"), "KD_CTRL_", "CTRL")
        fields(table("Commands", 0), "KD_CMD_", "CMD", {
            "KEY_DIR": lambda bit: expect("KD_CMD_KEY_DIR_RX", 1 << int(bit), "CMD field KEY_DIR"),
            "KEY_SLOT": key_slot})
        fields(table("Commands", 1), "KD_INJ_", "INJECT")
        status = table("STATUS")
        fields(status, "KD_ST_", "STATUS")
        states = [row[2] for row in status if names(row[1]) == ["RX_STATE"]]
        encoding = re.findall(r"(\d+) (Hunt|Sync|Loss)", states[0] if states else "")
        if len(encoding) != 3:
            raise Mismatch(f"{doc_path}: cannot read the RX_STATE encoding")
        for value, state in encoding:
            expect("KD_RX_STATE_" + state.upper(), int(value), "STATUS field RX_STATE")
        alarms = table("ALARM and the interrupt")
        fields(alarms, "KD_AL_", "ALARM")
        expect("KD_AL_ALL", sum(1 << int(row[0]) for row in alarms), "ALARM, every bit")

        # TCM and trail trace registers, whose tables carry the register name as their title
        fields(table("TCM_CTRLk"), "KD_TCM_", "TCM_CTRLk")
        fields(table("TTI_ADDR"), "KD_TTI_ADDR_", "TTI_ADDR")
        fields(table("TTI_RDATA"), "KD_TTI_RDATA_", "TTI_RDATA")
        fields(table("TTI_STATUS"), "KD_TTI_ST_", "TTI_STATUS")
        fields(table("TCM_STATUSk"), "KD_TCM_ST_", "TCM_STATUSk")
        fields(table("TTI_ALARM"), "KD_TTIAL_", "TTI_ALARM")
        level_alarms = table("TCM_ALARMk")
        defects = [row for row in level_alarms if names(row[1]) == ["LTC", "TSF"]]
        if len(defects) != 1:
            raise Mismatch(f"{doc_path}: cannot read the defect row of TCM_ALARMk")
        high, low = [int(b) for b in defects[0][0].split(":")]
        expect("KD_TAL_DEFECTS_MASK", ((1 << (high - low + 1)) - 1) << low, "TCM_ALARMk defects")
        events = [row for row in level_alarms if row is not defects[0]]
        fields(events, "KD_TAL_", "TCM_ALARMk")
        expect("KD_TAL_ALL", ((1 << (high + 1)) - 1) | sum(1 << int(row[0]) for row in events),
               "TCM_ALARMk, every bit")
    except Mismatch as error:
        print(f"KD-FAIL register header: {error}")
        return 1

    for error in errors:
        print(f"mismatch: {error}")
    if errors:
        print(f"KD-FAIL register header: {len(errors)} of {checked} checks differ")
        return 1
    print(f"KD-PASS register header: {checked} names, offsets, fields and reset values match the document")
    return 0


if __name__ == "__main__":
    sys.exit(main())
