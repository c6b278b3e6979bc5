#!/usr/bin/env python3
import sys

sys.exit("pnr_report: not written yet")
