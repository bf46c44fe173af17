"""Verible's form of a generated package, which make lint requires of every RTL file."""
import subprocess

COLUMN_LIMIT = 100


def verible_form(text):
    run = subprocess.run(
        ["verible-verilog-format", f"--column_limit={COLUMN_LIMIT}", "--failsafe_success=false", "-"],
        input=text, capture_output=True, text=True, check=False)
    if run.returncode != 0:
        raise SystemExit(f"verible-verilog-format failed: {run.stderr.strip()}")
    return run.stdout
