from bgl_sim import file_list, run

PARAMETERS = {"NUM_PATHS": 1}


def run_top(test_module, testcase, num_paths=1, extra_env=None):
    """Run one test on the shared top-level build of NUM_PATHS num_paths; bgl_sim locks the build itself.

    The test reads the build from BGL_NUM_PATHS.
    """
    sources = file_list("bdm.f") + file_list("dv/sva/all.f")
    # the diversity build is shared with the selector's top-level tests
    name = "top" if num_paths == 1 else "diversity/top"
    run(name, "bgl_bdm", sources, test_module, testcase, parameters=dict(PARAMETERS, NUM_PATHS=num_paths),
        extra_env={"BGL_NUM_PATHS": str(num_paths), **(extra_env or {})})
