#!/usr/bin/env python3
# ============================================================================
# test_unit_key.py
# Checks which changes move a unit's layout key
# ============================================================================

import os
import subprocess
import sys
import tempfile
import unittest
from pathlib import Path

KEYER = Path(__file__).resolve().parent / "unit_key.py"

INPUTS = {
    "design.v": "module unit(input a, output y);\n  assign y = ~a;\nendmodule\n",
    "config.mk": "CORE_UTILIZATION = 40\n",
    "constraint.sdc": "create_clock -period 2777 [get_ports clk]\n",
}


class UnitKeyTest(unittest.TestCase):
    def setUp(self):
        self.folder = tempfile.TemporaryDirectory()
        self.root = Path(self.folder.name)
        for name, text in INPUTS.items():
            (self.root / name).write_text(text)
        self.out = self.root / "keys" / "unit.layout"

    def tearDown(self):
        self.folder.cleanup()

    def run_keyer(self, *inputs):
        return subprocess.run(
            [sys.executable, str(KEYER), "--out", str(self.out), *inputs],
            cwd=self.root, capture_output=True, text=True,
        )

    def key(self):
        result = self.run_keyer(*INPUTS)
        self.assertEqual(result.returncode, 0, result.stderr)
        return self.out.read_text().splitlines()[0]

    def test_lists_every_input(self):
        self.key()
        names = [line.split(None, 1)[1] for line in self.out.read_text().splitlines()[1:]]
        self.assertEqual(names, list(INPUTS))

    def test_same_content_keeps_the_file(self):
        self.key()
        os.utime(self.out, (1, 1))
        for name in INPUTS:
            os.utime(self.root / name)
        self.key()
        self.assertEqual(self.out.stat().st_mtime, 1)

    def test_each_edit_moves_the_key(self):
        for name in INPUTS:
            with self.subTest(name=name):
                before = self.key()
                os.utime(self.out, (1, 1))
                path = self.root / name
                path.write_text(path.read_text() + "\n")
                self.assertNotEqual(self.key(), before)
                self.assertNotEqual(self.out.stat().st_mtime, 1)

    def test_renamed_input_moves_the_key(self):
        before = self.key()
        (self.root / "config.mk").rename(self.root / "other.mk")
        result = self.run_keyer("design.v", "other.mk", "constraint.sdc")
        self.assertEqual(result.returncode, 0, result.stderr)
        self.assertNotEqual(self.out.read_text().splitlines()[0], before)

    def test_missing_input_fails_and_keeps_the_key(self):
        before = self.key()
        result = self.run_keyer("design.v", "absent.mk")
        self.assertNotEqual(result.returncode, 0)
        self.assertIn("absent.mk", result.stderr)
        self.assertEqual(self.out.read_text().splitlines()[0], before)


if __name__ == "__main__":
    unittest.main()
