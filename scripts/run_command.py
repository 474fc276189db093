"""Logged runs of tools and simulations"""

import os
import subprocess
import time


def kill_session(session):
    """Kill every process of a session, each process group of it included.

    Tools such as sby and eqy start their solvers in process groups of their
    own, which a kill of the leader's group alone would leave running.
    """
    for entry in os.listdir("/proc"):
        if not entry.isdigit():
            continue
        try:
            with open(f"/proc/{entry}/stat", encoding="utf-8", errors="replace") as handle:
                fields = handle.read().rsplit(")", 1)[1].split()
        except OSError:
            continue
        if int(fields[3]) == session:
            try:
                os.kill(int(entry), 9)
            except OSError:
                pass


def run_measured(command, log_path, timeout, cwd, env=None, stop_at=None):
    """Run a command into a log; return exit code (None on time-out), wall and CPU seconds, and stopped.

    The CPU seconds are the user and system time of the command and its
    children, which grow less with the load of the machine than the wall time.
    With stop_at, a predicate on one line of output, the run is killed at the
    first such line while it still runs, and stopped is then true.
    """
    start = time.monotonic()
    with open(log_path, "w", encoding="utf-8") as log:
        log.write("$ " + " ".join(command) + "\n")
        log.flush()
        try:
            process = subprocess.Popen(
                command,
                cwd=cwd,
                env=env,
                stdin=subprocess.DEVNULL,
                stdout=log,
                stderr=subprocess.STDOUT,
                start_new_session=True,
            )
        except OSError as error:
            log.write(f"cannot start: {error}\n")
            return 127, time.monotonic() - start, 0.0, False

    # end the run early, with a note at the end of its log
    def stop(note):
        os.killpg(process.pid, 9)
        _, _, usage = os.wait4(process.pid, 0)
        process.returncode = -9
        with open(log_path, "a", encoding="utf-8") as log:
            log.write(f"\n{note}\n")
        return time.monotonic() - start, usage.ru_utime + usage.ru_stime

    # reap the process here rather than through Popen, to get its resource use
    with open(log_path, encoding="utf-8", errors="replace") as reader:
        reader.readline()
        pending = ""
        pause = 0.05
        while True:
            pid, status, usage = os.wait4(process.pid, os.WNOHANG)

            # stop at the first matching line while the run lasts
            if stop_at and not pid:
                pending += reader.read()
                *complete, pending = pending.split("\n")
                if any(stop_at(line) for line in complete):
                    seconds, cpu = stop("stopped at the first failed check")
                    return process.returncode, seconds, cpu, True

            if pid:
                process.returncode = os.waitstatus_to_exitcode(status)
                return process.returncode, time.monotonic() - start, usage.ru_utime + usage.ru_stime, False
            if time.monotonic() - start > timeout:
                seconds, cpu = stop(f"killed after {timeout:.0f} s")
                return None, seconds, cpu, False
            time.sleep(pause)
            pause = min(1.0 if stop_at is None else 0.5, pause * 1.5)
