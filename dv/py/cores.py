import os

# one BLAS thread a process, since the pools already put one worker on every core; NumPy reads these
# only when it is first imported, so this module is imported ahead of it
for name in ("OPENBLAS_NUM_THREADS", "OMP_NUM_THREADS", "MKL_NUM_THREADS"):
    os.environ[name] = "1"


def usable():
    return len(os.sched_getaffinity(0))


def workers(requested=None):
    # never more processes than the cores this process may run on
    if requested is None:
        return usable()
    return max(1, min(requested, usable()))
