# =============================================================================
# model_cli.py
# Pipe to the model command-line tool
# =============================================================================
"""Runs batches of commands through mrn_model_cli. The tool is taken from
$MRN_MODEL_CLI or build/model/mrn_model_cli (make model-cli builds it)."""

import os
import subprocess
import sys

ROOT = os.path.normpath(os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", ".."))


def tool_path():
    return os.environ.get("MRN_MODEL_CLI", os.path.join(ROOT, "build", "model", "mrn_model_cli"))


def run(commands):
    """Sends every command line, returns one reply line each."""
    path = tool_path()
    if not os.access(path, os.X_OK):
        print(f"model tool {path} not found, build it with make model-cli")
        print("0 passed, 1 failed")
        sys.exit(1)
    text = "".join(line + "\n" for line in commands)
    done = subprocess.run([path], input=text, capture_output=True, text=True, check=True)
    replies = done.stdout.splitlines()
    if len(replies) != len(commands):
        raise RuntimeError(f"model tool gave {len(replies)} replies to {len(commands)} commands")
    return replies


def fields(reply):
    """Splits 'key=value key=value' into a dict of strings."""
    result = {}
    for token in reply.split():
        key, _, value = token.partition("=")
        result[key] = value
    return result


def bits(text):
    return [] if text == "-" else [int(ch) for ch in text]


def ints(text):
    return [] if text == "-" else [int(v) for v in text.split(",")]


def bit_text(values):
    return "".join(str(int(v)) for v in values) or "-"


def int_text(values):
    return ",".join(str(int(v)) for v in values) or "-"


class Tally:
    """Counts results and prints the closing line."""

    def __init__(self):
        self.passed = 0
        self.failed = 0
        self.shown = 0

    def check(self, condition, message):
        if condition:
            self.passed += 1
        else:
            self.failed += 1
            if self.shown < 20:
                print("FAIL " + message)
                self.shown += 1
        return condition

    def finish(self):
        print(f"{self.passed} passed, {self.failed} failed")
        sys.exit(1 if self.failed else 0)
