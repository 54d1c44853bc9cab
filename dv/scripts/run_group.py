"""Run a command in its own process group, and end the whole group on a time-out."""
import os
import signal
import subprocess


def run_group(cmd, cwd, timeout=None):
    """Return (returncode, output), or (None, output so far) after a time-out.

    A time-out kills every process the command started, so a Verilator build or a
    simulation under make is never left running on its own.
    """
    proc = subprocess.Popen(cmd, cwd=cwd, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                            text=True, start_new_session=True)
    try:
        out, _ = proc.communicate(timeout=timeout)
        return proc.returncode, out
    except subprocess.TimeoutExpired:
        os.killpg(proc.pid, signal.SIGKILL)
        out, _ = proc.communicate()
        return None, out
