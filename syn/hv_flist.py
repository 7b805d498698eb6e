#!/usr/bin/env python3
import re
import sys
from pathlib import Path

INSTANCE = re.compile(r"^\s*(hv_\w+)\s+(?:#|\w+\s*\()", re.MULTILINE)
PACKAGE = re.compile(r"\b(hv_\w+_pkg)\s*::")


def expand(root, listing):
    # an entry is found next to the list or else from the repository root
    files = []
    for line in listing.read_text().splitlines():
        words = line.split()
        if not words or words[0].startswith(("//", "#", "-G")):
            continue
        if words[0] in ("-f", "-F"):
            base = root if words[0] == "-f" else listing.parent
            files += expand(root, base / words[1])
            continue
        if words[0].startswith(("+", "-")):
            sys.exit(f"unsupported entry in {listing}: {words[0]}")
        for base in (listing.parent, root):
            if (base / words[0]).is_file():
                files.append((base / words[0]).resolve())
                break
        else:
            sys.exit(f"missing {words[0]} in {listing}")
    return files


def unit_files(root, unit):
    # every file holds one module named like the file, so an instance name finds its file
    sources = {path.stem: path for path in (root / "rtl").glob("*/*.sv")
               if path.parent.name not in ("chk", "top")}
    top = f"hv_{unit}"
    if top not in sources:
        sys.exit(f"missing {top}.sv under rtl/")
    modules = []
    packages = set()
    pending = [top]
    while pending:
        name = pending.pop()
        if name in modules:
            continue
        modules.append(name)
        text = sources[name].read_text()
        packages.update(PACKAGE.findall(text))
        pending += [child for child in INSTANCE.findall(text)
                    if child in sources and not child.endswith("_pkg")]
    packages.discard("hv_pkg")
    missing = [name for name in packages if name not in sources]
    if missing:
        sys.exit(f"missing packages {' '.join(missing)}")
    ordered = ["hv_pkg"] + sorted(packages) + sorted(modules)
    return [sources[name].resolve() for name in ordered]


def main():
    root = Path(sys.argv[1]).resolve()
    unit = sys.argv[2]
    build = sys.argv[3] if len(sys.argv) > 3 else "full"
    if unit == "top":
        files = expand(root, root / "rtl" / f"hv_{build}.f")
    elif (root / "rtl" / unit / f"hv_{unit}.f").is_file():
        common = [root / "rtl" / "pkg" / "hv_pkg.sv"] + sorted((root / "rtl" / "common").glob("*.sv"))
        common = [path.resolve() for path in common]
        own = [path for path in expand(root, root / "rtl" / unit / f"hv_{unit}.f") if path not in common]
        files = common + own
    else:
        files = unit_files(root, unit)
    print("\n".join(str(path) for path in files))


if __name__ == "__main__":
    main()
