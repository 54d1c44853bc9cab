"""Run a command in its own process group, and end the whole group on a time-out."""
import os
import resource
import signal
import subprocess


def run_group(cmd, cwd, timeout=None, log=None, memory_limit=None, env=None):
    """Return (returncode, output), or (None, output so far) after a time-out.

    A time-out kills every process the command started, so a Verilator build or a
    simulation under make is never left running on its own. With log, the output
    goes to that file as it comes and is read back at the end. memory_limit caps
    the address space of the command and of everything it starts, in bytes.
    """
    def limit_memory():
        resource.setrlimit(resource.RLIMIT_AS, (memory_limit, memory_limit))

    options = {"cwd": cwd, "stderr": subprocess.STDOUT, "text": True, "env": env,
               "start_new_session": True}
    if memory_limit is not None:
        options["preexec_fn"] = limit_memory

    if log is None:
        proc = subprocess.Popen(cmd, stdout=subprocess.PIPE, **options)
        try:
            out, _ = proc.communicate(timeout=timeout)
            return proc.returncode, out
        except subprocess.TimeoutExpired:
            os.killpg(proc.pid, signal.SIGKILL)
            out, _ = proc.communicate()
            return None, out

    with open(log, "w") as stream:
        proc = subprocess.Popen(cmd, stdout=stream, **options)
        try:
            code = proc.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(proc.pid, signal.SIGKILL)
            proc.wait()
            code = None
    with open(log, errors="replace") as stream:
        return code, stream.read()
