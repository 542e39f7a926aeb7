#!/usr/bin/env python3
# ============================================================================
# equiv.py : prove one mutant row equal to the unchanged RTL
# ============================================================================

import os
import shutil
import subprocess
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))
import mutate  # noqa: E402

HERE = os.path.dirname(os.path.abspath(__file__))


def expand(list_file, root):
    """Source files and defines of a file list, with paths under root."""
    lines = []
    with open(os.path.join(root, list_file)) as handle:
        for text in handle:
            text = text.split("//")[0].strip()
            if not text:
                continue
            if text.startswith("-f "):
                lines += expand(text[3:].strip(), root)
            elif text.startswith("-"):
                lines.append(text)
            else:
                lines.append(os.path.join(root, text))
    return lines


def copy_rtl(root, row=None):
    shutil.rmtree(root, ignore_errors=True)
    shutil.copytree("rtl", os.path.join(root, "rtl"))
    if row is not None and not mutate.apply(root, row):
        sys.exit(f"mutant-equiv: row {row['id']} does not apply, its line is gone")
    with open(os.path.join(root, "small.f"), "w") as handle:
        handle.write("\n".join(expand("rtl/bsk_small.f", root)) + "\n")
    return os.path.join(root, "small.f")


def main():
    config = sys.argv[1]
    name, kind = os.path.splitext(os.path.basename(config))
    row_id = name.replace("row", "")
    rows = [row for row in mutate.read_table() if row["id"] == row_id]
    if len(rows) != 1:
        sys.exit(f"mutant-equiv: no single row {row_id} in the table")
    row = rows[0]

    # Unchanged and mutated copies of the RTL
    work = os.path.abspath(os.path.join(sys.argv[2] if len(sys.argv) > 2 else "build/mutant-equiv", name))
    os.makedirs(work, exist_ok=True)
    gold = copy_rtl(os.path.join(work, "gold"))
    gate = copy_rtl(os.path.join(work, "gate"), row)
    unchanged = subprocess.run(["diff", "-rq", os.path.join(work, "gold", "rtl"), os.path.join(work, "gate", "rtl")],
                               capture_output=True, text=True)
    if unchanged.returncode != 1:
        sys.exit(f"mutant-equiv: row {row_id} leaves the copy unchanged")

    # Config with the copies' file lists filled in
    with open(config) as handle:
        text = handle.read()
    text = text.replace("@GOLD@", gold).replace("@GATE@", gate).replace("@HERE@", HERE)
    job = os.path.join(work, name + kind)
    with open(job, "w") as handle:
        handle.write(text)
    tool = {".eqy": ["eqy", "-f"], ".sby": ["sby", "-f"], ".ys": ["yosys", "-q", "-l", name + ".log", "-s"]}[kind]
    result = subprocess.run(tool + [job], cwd=work)
    status = "passed" if result.returncode == 0 else "FAILED"
    print(f"mutant-equiv: row {row_id} {status}")
    return 0 if result.returncode == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
