from model.bglmodel import transaction as tx

QPSK = tx.MOD_QPSK
PSK8 = tx.MOD_8PSK
# UW to UW for QPSK bursts of RS(48,32) with m = 1
QPSK_BURST_SYMBOLS = tx.UW_LENGTH + tx.HEADER_SYMBOLS + tx.payload_symbol_count(48, QPSK)

# Carrier near DC with the derotator FCW more than 9.8e-4 Rs from it, so that the loop integrator holds the
# difference. Bursts of RS(48,32) with m = 1 and D = 2, whose UW and header repeat from burst to burst.
#
# drift: the carrier starts at start_rs and moves by rate_rs per symbol, through DC near symbol
#   start_rs / rate_rs, while the path tracks on the FCW of its first cold line.
# cold line: the carrier sits at DC, and the first cold search with M_acq = 4 runs on 8PSK bursts, whose
#   fourth power carries a line from the UW and header alone. The NumPy search model put that line 1.5e-3
#   to 5.8e-3 Rs off at 14 dB and 1.6e-3 to 2.3e-3 Rs off at 20 dB (30 and 12 seeds), against at most
#   8e-4 Rs for QPSK at 20 dB or for 8PSK with M_acq = 8. A QPSK case therefore opens with lead_frames
#   frames of 8PSK at the same Es/N0.
# burst line: the carrier sits on the first line of the burst rate, 1/352 Rs, where the repeated UW and
#   header put their mean at DC much as a carrier at DC does (0.052 of the amplitude against 0.066 at DC
#   for these bursts). The check band is centred on the carrier.
DC_DRIFT_CASES = {
    "dc_drift_qpsk_s1": dict(seed=1, modulation=QPSK, esn0_db=20.0, start_rs=3e-3, rate_rs=1e-7, symbols=35000,
                             m_acq_log2=2, dc_shift=12, demap=185),
    "dc_drift_8psk_s2": dict(seed=2, modulation=PSK8, esn0_db=14.0, start_rs=3e-3, rate_rs=1e-7, symbols=35000,
                             m_acq_log2=3, dc_shift=12, demap=0),
    "dc_cold_line_8psk_s3": dict(seed=3, modulation=PSK8, esn0_db=14.0, start_rs=0.0, rate_rs=0.0, symbols=16000,
                                 m_acq_log2=2, dc_shift=14, demap=0),
    "dc_cold_line_qpsk_s4": dict(seed=4, modulation=QPSK, esn0_db=20.0, start_rs=0.0, rate_rs=0.0, symbols=17000,
                                 m_acq_log2=2, dc_shift=14, demap=185, lead_frames=2),
    "dc_burst_line_qpsk_s5": dict(seed=5, modulation=QPSK, esn0_db=20.0, start_rs=1 / QPSK_BURST_SYMBOLS,
                                  rate_rs=0.0, symbols=17000, m_acq_log2=2, dc_shift=14, demap=185,
                                  centre_rs=1 / QPSK_BURST_SYMBOLS),
}
DC_DRIFT_DIVERSITY = ["dc_cold_line_qpsk_s4"]
