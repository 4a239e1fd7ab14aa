#!/usr/bin/env python3
# =============================================================================
# pytest_count.py : pytest run that ends with the closing count line
# =============================================================================
import sys

import pytest


class Counter:
    def __init__(self):
        self.passed = 0
        self.failed = 0

    def pytest_runtest_logreport(self, report):
        if report.when == "call":
            if report.passed:
                self.passed += 1
            else:
                self.failed += 1
        elif report.failed:
            self.failed += 1


counter = Counter()
status = pytest.main(["-q", "-p", "no:cacheprovider", *sys.argv[1:]], plugins=[counter])
if counter.passed + counter.failed == 0:
    counter.failed = 1
print(f"{counter.passed} passed, {counter.failed} failed")
sys.exit(0 if status == 0 and counter.failed == 0 else 1)
