#!/usr/bin/env python3
# ============================================================================
# test_unit_key.py
# Checks which edits move a unit's layout key
# ============================================================================

import os
import subprocess
import sys
import tempfile
import unittest
from pathlib import Path

KEYER = Path(__file__).resolve().parent / "unit_key.py"

SOURCES = {
    "common/pkg.sv": "package demo_pkg;\n  localparam int Width = 8;\nendpackage\n",
    "common/ram.sv": "module demo_ram;\nendmodule\n",
    "alpha/alpha_core.sv": "module alpha_core;\n  demo_ram u_ram ();\nendmodule\n",
    "alpha/alpha.sv": (
        "module alpha import demo_pkg::*; ();\n"
        "  // beta is named here in a comment only\n"
        "  alpha_core u_core ();\n"
        "endmodule\n"
    ),
    "beta/beta.sv": "module beta;\n  `include \"beta_fields.svh\"\nendmodule\n",
    "beta/beta_fields.svh": "localparam int Fields = 3;\n",
}

LIST = "\n".join(
    ["// sources", "common/pkg.sv", "common/ram.sv", "alpha/alpha_core.sv", "alpha/alpha.sv", "beta/beta.sv"]
) + "\n"


class UnitKeyTest(unittest.TestCase):
    def setUp(self):
        self.folder = tempfile.TemporaryDirectory()
        self.root = Path(self.folder.name)
        for name, text in SOURCES.items():
            path = self.root / "rtl" / name
            path.parent.mkdir(parents=True, exist_ok=True)
            path.write_text(text)
        (self.root / "rtl" / "top.f").write_text(LIST)
        (self.root / "config.mk").write_text("CORE_UTILIZATION = 40\n")

    def tearDown(self):
        self.folder.cleanup()

    def key(self, top):
        out = self.root / "keys" / f"{top}.key"
        result = subprocess.run(
            [sys.executable, str(KEYER), "--list", "rtl/top.f", "--top", top,
             "--out", str(out), "config.mk"],
            cwd=self.root, capture_output=True, text=True,
        )
        self.assertEqual(result.returncode, 0, result.stderr)
        return out

    def edit(self, name, text):
        path = self.root / name
        path.write_text(path.read_text() + text)

    def test_lists_only_the_sources_in_use(self):
        labels = [line.split(None, 1)[1] for line in self.key("alpha").read_text().splitlines()[1:]]
        self.assertEqual(
            labels,
            ["top alpha", "rtl/common/pkg.sv", "rtl/common/ram.sv", "rtl/alpha/alpha_core.sv", "rtl/alpha/alpha.sv",
             "config.mk"],
        )

    def test_follows_includes(self):
        labels = [line.split(None, 1)[1] for line in self.key("beta").read_text().splitlines()[1:]]
        self.assertIn("rtl/beta/beta_fields.svh", labels)

    def test_same_content_keeps_the_file(self):
        out = self.key("alpha")
        os.utime(out, (1, 1))
        self.edit("rtl/beta/beta.sv", "// other unit\n")
        self.key("alpha")
        self.assertEqual(out.stat().st_mtime, 1)

    def test_touch_without_edit_keeps_the_file(self):
        out = self.key("alpha")
        os.utime(out, (1, 1))
        os.utime(self.root / "rtl" / "common" / "ram.sv")
        self.key("alpha")
        self.assertEqual(out.stat().st_mtime, 1)

    def test_edits_that_move_the_key(self):
        for name in ("rtl/common/ram.sv", "rtl/common/pkg.sv", "rtl/alpha/alpha.sv", "config.mk"):
            with self.subTest(name=name):
                before = self.key("alpha").read_text()
                self.edit(name, "\n// edited\n")
                after = self.key("alpha").read_text()
                self.assertNotEqual(before.splitlines()[0], after.splitlines()[0])

    def test_include_edit_moves_the_key(self):
        before = self.key("beta").read_text()
        self.edit("rtl/beta/beta_fields.svh", "localparam int More = 1;\n")
        self.assertNotEqual(before.splitlines()[0], self.key("beta").read_text().splitlines()[0])

    def test_missing_top_fails(self):
        result = subprocess.run(
            [sys.executable, str(KEYER), "--list", "rtl/top.f", "--top", "gamma",
             "--out", "keys/gamma.key"],
            cwd=self.root, capture_output=True, text=True,
        )
        self.assertNotEqual(result.returncode, 0)
        self.assertFalse((self.root / "keys" / "gamma.key").exists())

    def test_missing_settings_file_fails(self):
        result = subprocess.run(
            [sys.executable, str(KEYER), "--list", "rtl/top.f", "--top", "alpha",
             "--out", "keys/alpha.key", "absent.mk"],
            cwd=self.root, capture_output=True, text=True,
        )
        self.assertNotEqual(result.returncode, 0)


if __name__ == "__main__":
    unittest.main()
