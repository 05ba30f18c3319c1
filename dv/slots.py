"""Processor slots shared by the runners of one build."""
import argparse
import contextlib
import fcntl
import os
import shutil
import subprocess
import sys
import tempfile
import threading
import time

# Folder of slot files that .ci/run sets for every runner it starts
ENV = "PNP_SLOTS"


class Slots:
    """A budget of processor slots, held as flock locks on files of one folder.

    Every simulation, build or proof takes its slots before it starts and
    gives them back when it ends. Runners that share the folder share the
    budget. Without the folder a runner makes a private budget of its own
    size. The kernel drops a lock when its holder dies, so a crashed runner
    never keeps a slot."""

    def __init__(self, private_count):
        folder = os.environ.get(ENV, "")
        self.private = not folder
        if self.private:
            folder = tempfile.mkdtemp(prefix="pnp-slots-")
            make_folder(folder, private_count)
        self.folder = folder
        self.names = sorted(n for n in os.listdir(folder) if n.startswith("slot."))
        if not self.names:
            raise SystemExit(f"{folder} holds no slot files")
        self.count = len(self.names)
        self.turn = threading.Condition()
        self.tickets = 0
        self.serving = 0

    def close(self):
        if self.private:
            shutil.rmtree(self.folder, ignore_errors=True)

    def describe(self):
        where = "a private budget" if self.private else f"the shared budget in {self.folder}"
        return f"{self.count} slots from {where}"

    @contextlib.contextmanager
    def take(self, count=1):
        """Hold count slots (at most the whole budget) for the body of a with block."""
        count = max(1, min(count, self.count))
        held = {}

        # Send the threads of this process to the gate one at a time, in the
        # order they asked, so that a runner's first jobs start first
        with self.turn:
            ticket = self.tickets
            self.tickets += 1
            while ticket != self.serving:
                self.turn.wait()
        try:
            # Gather under the gate lock, so that two runners that each need
            # several slots never hold part of them and wait for each other
            with open(os.path.join(self.folder, "gate"), "a") as gate:
                fcntl.flock(gate, fcntl.LOCK_EX)
                while True:
                    for name in self.names:
                        if len(held) == count:
                            break
                        if name in held:
                            continue
                        handle = open(os.path.join(self.folder, name), "a")
                        try:
                            fcntl.flock(handle, fcntl.LOCK_EX | fcntl.LOCK_NB)
                            held[name] = handle
                        except BlockingIOError:
                            handle.close()
                    if len(held) == count:
                        break
                    time.sleep(0.2)
        except BaseException:
            for handle in held.values():
                handle.close()
            raise
        finally:
            with self.turn:
                self.serving += 1
                self.turn.notify_all()
        try:
            yield len(held)
        finally:
            for handle in held.values():
                handle.close()


def make_folder(folder, count):
    """Create a budget of count slots in folder."""
    os.makedirs(folder, exist_ok=True)
    for number in range(count):
        open(os.path.join(folder, f"slot.{number:03d}"), "a").close()
    open(os.path.join(folder, "gate"), "a").close()


def main():
    parser = argparse.ArgumentParser(description="create a slot folder, or run a command in slots")
    parser.add_argument("--create", metavar="FOLDER", help="create a folder of --count slots")
    parser.add_argument("--count", type=int, default=1, help="slots to create, or to hold for --run")
    parser.add_argument("--run", action="store_true", help="run the command after -- in slots of the budget")
    parser.add_argument("command", nargs=argparse.REMAINDER)
    opts = parser.parse_args()
    if opts.create:
        make_folder(opts.create, opts.count)
        print(f"slots: {opts.count} in {opts.create}", flush=True)
        return 0
    command = opts.command[1:] if opts.command[:1] == ["--"] else opts.command
    if not opts.run or not command:
        parser.error("give --create FOLDER, or --run -- COMMAND")
    budget = Slots(os.cpu_count() or 2)
    try:
        with budget.take(opts.count):
            return subprocess.run(command).returncode
    finally:
        budget.close()


if __name__ == "__main__":
    sys.exit(main())
