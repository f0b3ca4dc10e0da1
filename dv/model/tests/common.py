import argparse
import pathlib
import sys
import time

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent.parent))


class Checker:
    def __init__(self, name):
        self.name = name
        self.failures = 0
        self.checks = 0
        self.start = time.time()
        parser = argparse.ArgumentParser()
        parser.add_argument("--out", required=True, help="scratch folder")
        self.args = parser.parse_args()
        self.out = pathlib.Path(self.args.out)
        self.out.mkdir(parents=True, exist_ok=True)

    def check(self, condition, message):
        self.checks += 1
        if not condition:
            self.failures += 1
            print(f"FAIL {message}")
        return bool(condition)

    def finish(self):
        elapsed = time.time() - self.start
        print(f"{self.name}: {self.checks} checks, {self.failures} failed, {elapsed:.1f} s")
        if self.failures or self.checks == 0:
            print("TEST FAILED")
            sys.exit(1)
        print("TEST PASSED")
        sys.exit(0)
