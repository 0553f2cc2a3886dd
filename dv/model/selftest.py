"""Model self-test runner."""

import subprocess
import sys
import tempfile
from pathlib import Path

HERE = Path(__file__).resolve().parent


class Suite:
    """Self-tests of one model, registered with the check decorator."""

    def __init__(self, name):
        self.name = name
        self.checks = []

    def check(self, func):
        self.checks.append(func)
        return func

    def run(self, skip=(), verbose=True):
        """Run every self-test not named in skip, and give the number run and the failures."""
        failures = []
        ran = 0
        for func in self.checks:
            if func.__name__ in skip:
                continue
            ran += 1
            try:
                func()
                if verbose:
                    print(f"{self.name} self-test {func.__name__}: pass", flush=True)
            except AssertionError as err:
                failures.append(f"{self.name} self-test {func.__name__}: FAIL {err}")
                print(failures[-1], flush=True)
        return ran, failures

    def main(self):
        ran, failures = self.run()
        print(f"{self.name} self-tests: {ran - len(failures)} passed, {len(failures)} failed")
        return 1 if failures else 0


def replay_log(script, lines, replace=None, variant="rail"):
    """Run a post script on a hand-worked bench log, with one line replaced, and give its exit code and output."""
    if replace:
        lines = [replace[1] if line == replace[0] else line for line in lines]
    with tempfile.TemporaryDirectory() as folder:
        Path(folder, "bench.log").write_text("\n".join(lines) + "\n")
        done = subprocess.run([sys.executable, str(HERE / script), "--variant", variant,
                               "--case-dir", folder], capture_output=True, text=True)
    return done.returncode, done.stdout + done.stderr
