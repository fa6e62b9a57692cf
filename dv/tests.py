"""Test table: the TESTS list of every dv/tests/<unit>/table.py, in name order."""

import importlib.util
from pathlib import Path

TESTS = []
for table in sorted(Path(__file__).resolve().parent.glob("tests/*/table.py")):
    spec = importlib.util.spec_from_file_location(f"table_{table.parent.name}", table)
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    TESTS += [{"dir": table.parent, **entry} for entry in module.TESTS]
