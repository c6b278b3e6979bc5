import fcntl

from bgl_sim import BUILD, ROOT, build, file_list, run

PARAMETERS = {"NUM_PATHS": 1}


def checker_sources(listing=ROOT / "dv" / "sva" / "all.f"):
    """Checkers and bind files of every unit (paths from the repository root, -f nests)."""
    sources = []
    for line in listing.read_text().splitlines():
        line = line.split("//")[0].strip()
        if line.startswith("-f "):
            sources += checker_sources(ROOT / line[3:].strip())
        elif line:
            sources.append(ROOT / line)
    return sources


def run_top(test_module, testcase):
    """Build the top level under a file lock, then run one test on it.

    Several test files share the "top" build and pytest-xdist runs them in
    separate workers, so the first one builds while the others wait; the
    build inside run() then finds nothing to do.
    """
    sources = file_list("bdm.f") + checker_sources()
    BUILD.mkdir(parents=True, exist_ok=True)
    with open(BUILD / "top.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        build("top", "bgl_bdm", sources, PARAMETERS)
    run("top", "bgl_bdm", sources, test_module, testcase, parameters=PARAMETERS)
