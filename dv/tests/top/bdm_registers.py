import cocotb
import numpy as np
from cocotb.triggers import RisingEdge

from bdm_bench import Bench, RegisterAccess, make_stimulus, register_map
from bdm_cases import CHANNEL, CODE_SHORT, QPSK, SEED, configure, traffic_specs, warm_up

# REGISTERS (interface specification, Registers)
GAP = 0x044
TRIAL_DELAY = 0x050
IRQ_STATUS = 0x080
IRQ_RAW = 0x088
PATH_STATE = 0x100

IRQ_LOCK_GAINED = 4
IRQ_LOCK_LOST = 5
FRAME_LOCK = 6


def send_address(bench, address):
    interface = bench.axil.write_if
    aw = interface.aw_channel._transaction_obj()
    aw.awaddr = address
    aw.awprot = 0
    interface.aw_channel.send_nowait(aw)


def send_data(bench, value, strobe=0xF):
    interface = bench.axil.write_if
    w = interface.w_channel._transaction_obj()
    w.wdata = value
    w.wstrb = strobe
    interface.w_channel.send_nowait(w)


async def bvalid_within(dut, cycles):
    for _ in range(cycles):
        await RisingEdge(dut.clk_i)
        if int(dut.s_axil_bvalid.value):
            return True
    return False


def report(dut, errors):
    for text in errors[:20]:
        dut._log.error(text)
    assert not errors, f"{len(errors)} errors, first: {errors[0]}"


# WRITE CHANNEL ORDER
@cocotb.test()
async def write_data_before_address(dut):
    """A write whose W beat comes before its AW beat, by a few cycles or in the same cycle, takes the AW address."""
    bench = Bench(dut, seed=SEED)
    await bench.start()
    registers = RegisterAccess(bench.axil)
    errors = []
    trials = ((GAP, 0x1234, 6), (TRIAL_DELAY, 0x00ABCDEF, 1), (GAP, 0x0F0F, 0), (TRIAL_DELAY, 0x00123456, 0),
              (GAP, 0xBEEF, 17))
    for address, value, lead in trials:
        other = TRIAL_DELAY if address == GAP else GAP
        before, _ = await registers.read(other)
        send_data(bench, value)
        if lead:
            if await bvalid_within(dut, lead):
                errors.append(f"{address:#05x} lead {lead}: bvalid rose before the address was sent")
        send_address(bench, address)
        b = await bench.axil.write_if.b_channel.recv()
        if int(b.bresp) != 0:
            errors.append(f"{address:#05x} lead {lead}: write answered {int(b.bresp)}")
        read, _ = await registers.read(address)
        if read != value:
            errors.append(f"{address:#05x} lead {lead}: read {read:#x}, expected {value:#x}")
        after, _ = await registers.read(other)
        if after != before:
            errors.append(f"{other:#05x} changed by a write to {address:#05x}: {before:#x} -> {after:#x}")

    # misaligned address after the data: refused, nothing written
    before, _ = await registers.read(GAP)
    send_data(bench, 0x5555)
    await bvalid_within(dut, 4)
    send_address(bench, GAP + 2)
    b = await bench.axil.write_if.b_channel.recv()
    if int(b.bresp) != 2:
        errors.append(f"misaligned write after its data answered {int(b.bresp)}, expected SLVERR")
    read, _ = await registers.read(GAP)
    if read != before:
        errors.append(f"GAP changed by a refused write: {before:#x} -> {read:#x}")
    errors += bench.reset_errors
    report(dut, errors)


# PATH STATUS AFTER TRAFFIC
@cocotb.test()
async def status_after_traffic(dut):
    """Frame lock raises the gained-lock interrupt once, a W1C clears it for good while the lock holds, and a
    reset after traffic brings every register back to its reset value."""
    rng = np.random.default_rng(SEED)
    specs = warm_up(rng) + traffic_specs(rng, [CODE_SHORT], 3)
    stimulus = make_stimulus(specs, SEED, CHANNEL, tail_frames=[(CODE_SHORT, [QPSK, QPSK])])
    bench = Bench(dut, seed=SEED)
    await bench.start()
    registers = RegisterAccess(bench.axil)
    await configure(registers, stimulus.channel.rolloff)
    errors = []
    bench.load(stimulus.words)

    # wait for frame lock
    limit = int(len(stimulus.words) * 1.2) + 20000
    start = bench.cycle
    while True:
        state, _ = await registers.read(PATH_STATE)
        if state >> FRAME_LOCK & 1:
            break
        if bench.cycle - start > limit:
            raise AssertionError(f"watchdog: no frame lock in {limit} cycles, PATH_STATE {state:#x}")
        await bench.wait_cycles(256)
    dut._log.info("frame lock at cycle %d, sample %d", bench.cycle, bench.position)

    raw, _ = await registers.read(IRQ_RAW)
    if not raw >> IRQ_LOCK_GAINED & 1:
        errors.append(f"IRQ_RAW {raw:#x} after frame lock, gained-lock bit clear")
    await registers.write(IRQ_STATUS, 1 << IRQ_LOCK_GAINED)
    await bench.wait_cycles(64)
    raw, _ = await registers.read(IRQ_RAW)
    state, _ = await registers.read(PATH_STATE)
    if raw >> IRQ_LOCK_LOST & 1 or not state >> FRAME_LOCK & 1:
        errors.append(f"frame lock not held after the W1C: IRQ_RAW {raw:#x}, PATH_STATE {state:#x}")
    elif raw >> IRQ_LOCK_GAINED & 1:
        errors.append(f"gained-lock bit set again by a lock that held: IRQ_RAW {raw:#x}")

    # reset once the samples are out
    await bench.run_until(lambda: bench.position >= len(bench.words), limit, "end of samples")
    await bench.wait_cycles(2000)
    await bench.reset(20)
    for register in register_map():
        value, response = await registers.read(register.address)
        if response != 0:
            errors.append(f"{register.name}: read after reset answered {response}")
        elif register.reset is not None and value != register.reset:
            errors.append(f"{register.name}: {value:#010x} after reset, expected {register.reset:#010x}")
    errors += bench.reset_errors
    report(dut, errors)
