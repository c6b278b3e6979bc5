from pathlib import Path

import pytest

from bgl_sim import file_list, run

HERE = Path(__file__).resolve().parent
COVER = HERE.parents[1] / "sva" / "bgl_saturate_cover.sv"

# unit, wrapper, source list, cocotb module, tests
UNITS = {
    "ingest": ("bgl_ingest_sat", "frontend.f", "sat_ingest.py", ["ingest_dc_sites"]),
    "derotator": ("bgl_derotator_sat", "frontend.f", "sat_derotator.py", ["derotator_sine_cosine",
                                                                              "derotator_mixer_sites"]),
    "interpolator": ("bgl_interpolator_sat", "timing.f", "sat_interpolator.py", ["interpolator_farrow_terms"]),
    "carrier": ("bgl_carrier_rec_sat", "carrier.f", "sat_carrier.py", ["carrier_sites"]),
    "timing": ("bgl_timing_est_sat", "timing.f", "sat_timing.py", ["timing_sites"]),
    "freq_search": ("bgl_freq_search_sat", "acq.f", "sat_freq_search.py", ["freq_search_sites",
                                                                                 "freq_search_normalizer_site"]),
    "demapper": ("bgl_demapper_sat", "carrier.f", "sat_demapper.py", ["demapper_esn0_sites",
                                                                            "demapper_weight_sites",
                                                                            "demapper_power_site"]),
}

CASES = [(unit, test) for unit, (_, _, _, tests) in UNITS.items() for test in tests]


@pytest.mark.parametrize("unit,testcase", CASES)
def test_saturation(unit, testcase):
    wrapper, sources, module, _ = UNITS[unit]
    files = file_list("common.f") + file_list(sources) + [HERE / f"{wrapper}.sv", COVER]
    run(f"saturation/{unit}", wrapper, files, HERE / module, testcase)
