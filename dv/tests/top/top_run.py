from bgl_sim import file_list, run

PARAMETERS = {"NUM_PATHS": 1}


def run_top(test_module, testcase):
    """Run one test on the shared "top" build; bgl_sim locks the build itself."""
    sources = file_list("bdm.f") + file_list("dv/sva/all.f")
    run("top", "bgl_bdm", sources, test_module, testcase, parameters=PARAMETERS)
