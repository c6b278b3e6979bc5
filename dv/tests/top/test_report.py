from pathlib import Path

from bgl_sim import ROOT, file_list, run

HERE = Path(__file__).resolve().parent
SOURCES = (file_list("common.f") + [ROOT / "rtl" / "top" / "bgl_report.sv", ROOT / "dv" / "sva" / "bgl_fifo_sva.sv",
                                     ROOT / "dv" / "sva" / "bgl_report_cover.sv"])


def test_report():
    run("report", "bgl_report", SOURCES, HERE / "report_cocotb.py", "reports_meet", parameters={"NUM_PATHS": 2})
