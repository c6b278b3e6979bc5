# COMMAND[0] while the UW or header of burst 1 of frame 3 is received: (seed, carrier in Rs, symbols from
# the start of that UW to the write)
RESTART_OFFSETS = (5, 20, 35, 50, 65, 80, 95, 110, 125, 140, 150)
RESTART_SEEDS = range(1, 9)
RESTART_CASES = {f"restart_in_uw_o{offset}_s{seed}": (seed, 0.0117, offset)
                 for seed in RESTART_SEEDS for offset in RESTART_OFFSETS}
# start-up at BPSK 6 dB with the carrier at 0.0025 Rs: (seed, carrier in Rs)
STARTUP_CASES = {f"startup_6db_s{seed}": (seed, 0.0025) for seed in range(1, 33)}
