import random

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge

from bdm_bench import Bench, RegisterAccess, register_map
from bdm_cases import SEED

# plain RW registers that act only on reacquisition, so writes here leave an idle block alone
TARGETS = ("GAP", "STORE_ERROR", "RETRY", "TRIAL_DELAY", "TRIAL_PERIOD")
TIMEOUT_US = 50


def targets():
    by_name = {register.name: register for register in register_map()}
    return [by_name[name] for name in TARGETS]


async def send_address(bench, address):
    interface = bench.axil.write_if
    aw = interface.aw_channel._transaction_obj()
    aw.awaddr = address
    aw.awprot = 0
    await interface.aw_channel.send(aw)


async def send_data(bench, value, strobe=0xF):
    interface = bench.axil.write_if
    w = interface.w_channel._transaction_obj()
    w.wdata = value
    w.wstrb = strobe
    await interface.w_channel.send(w)


async def hold_responses(bench, held):
    # bready changes at a falling edge, clear of the sampling edge
    await FallingEdge(bench.dut.clk_i)
    bench.axil.write_if.b_channel.pause = held


async def wait_accepted(dut, channel, cycles=16):
    """Wait until the next address or data handshake; False if none came within cycles."""
    valid = {"aw": dut.s_axil_awvalid, "w": dut.s_axil_wvalid}[channel]
    ready = {"aw": dut.s_axil_awready, "w": dut.s_axil_wready}[channel]
    for _ in range(cycles):
        await RisingEdge(dut.clk_i)
        if int(valid.value) and int(ready.value):
            return True
    return False


async def read_all(registers, chosen):
    return {register.name: (await registers.read(register.address))[0] for register in chosen}


async def collect_responses(bench, count, errors, label):
    for index in range(count):
        b = await bench.axil.write_if.b_channel.recv()
        if int(b.bresp) != 0:
            errors.append(f"{label}: write {index} answered {int(b.bresp)}")


def compare(expected, read, errors, label):
    for name, value in expected.items():
        if read[name] != value:
            errors.append(f"{label}: {name} read {read[name]:#x}, expected {value:#x}")


def report(dut, errors):
    for text in errors[:20]:
        dut._log.error(text)
    assert not errors, f"{len(errors)} errors, first: {errors[0]}"


# ADDRESS AHEAD OF DATA
@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def address_ahead_of_data(dut):
    """The next write's address, waiting while the block still holds the previous address, does not replace it."""
    bench = Bench(dut, seed=SEED)
    await bench.start()
    registers = RegisterAccess(bench.axil)
    chosen = targets()
    errors = []

    for first, second, wait in ((0, 1, 6), (2, 3, 1), (4, 0, 20)):
        expected = await read_all(registers, chosen)
        values = [0x1357 + 0x1111 * first, 0x2468 + 0x1010 * second]
        await send_address(bench, chosen[first].address)
        await send_address(bench, chosen[second].address)
        if not await wait_accepted(dut, "aw"):
            errors.append(f"{chosen[first].name}: address not accepted")
        for _ in range(wait):
            await RisingEdge(dut.clk_i)
        await send_data(bench, values[0])
        await send_data(bench, values[1])
        await collect_responses(bench, 2, errors, f"{chosen[first].name} then {chosen[second].name}")
        expected[chosen[first].name] = values[0] & chosen[first].mask
        expected[chosen[second].name] = values[1] & chosen[second].mask
        compare(expected, await read_all(registers, chosen), errors,
                f"{chosen[first].name} then {chosen[second].name}, data {wait} cycles late")

    errors += bench.reset_errors
    report(dut, errors)


# RESPONSE HELD
@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def response_held(dut):
    """With bready low, the next write waits for the response, and a third address waiting behind it changes
    neither write."""
    bench = Bench(dut, seed=SEED)
    await bench.start()
    registers = RegisterAccess(bench.axil)
    chosen = targets()
    errors = []
    expected = await read_all(registers, chosen)
    values = (0x00A5A5, 0x005A5A, 0x00C3C3)

    await hold_responses(bench, True)
    await send_address(bench, chosen[0].address)
    await send_data(bench, values[0])
    for register, value in zip(chosen[1:3], values[1:]):
        await send_address(bench, register.address)
        await send_data(bench, value)
    for _ in range(12):
        await RisingEdge(dut.clk_i)

    # the first write has taken effect, the second waits for its response
    held = await read_all(registers, chosen)
    if held[chosen[0].name] != values[0] & chosen[0].mask:
        errors.append(f"response held: {chosen[0].name} read {held[chosen[0].name]:#x} before its response")
    if held[chosen[1].name] != expected[chosen[1].name]:
        errors.append(f"response held: {chosen[1].name} changed to {held[chosen[1].name]:#x} "
                      "while the previous response was held")

    await hold_responses(bench, False)
    await collect_responses(bench, 3, errors, "response held")
    for register, value in zip(chosen[:3], values):
        expected[register.name] = value & register.mask
    compare(expected, await read_all(registers, chosen), errors, "response held")

    errors += bench.reset_errors
    report(dut, errors)


# RANDOM CHANNEL TIMING
@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def random_channel_timing(dut):
    """Writes whose address, data and response channels run with independent random delays land in order,
    each at its own address."""
    bench = Bench(dut, seed=SEED)
    await bench.start()
    registers = RegisterAccess(bench.axil)
    chosen = targets()
    rng = random.Random(SEED)
    errors = []
    expected = await read_all(registers, chosen)
    writes = [(rng.choice(chosen), rng.getrandbits(32)) for _ in range(64)]

    async def addresses():
        for register, _ in writes:
            for _ in range(rng.choice((0, 0, 1, 3))):
                await RisingEdge(dut.clk_i)
            await send_address(bench, register.address)
            if not await wait_accepted(dut, "aw", cycles=200):
                errors.append(f"random timing: address {register.name} not accepted")

    async def data():
        for _, value in writes:
            for _ in range(rng.choice((0, 0, 2, 5))):
                await RisingEdge(dut.clk_i)
            await send_data(bench, value)
            if not await wait_accepted(dut, "w", cycles=200):
                errors.append(f"random timing: data {value:#x} not accepted")

    async def responses():
        while True:
            await hold_responses(bench, rng.random() < 0.4)
            for _ in range(rng.randint(1, 6)):
                await RisingEdge(dut.clk_i)

    address_task = cocotb.start_soon(addresses())
    data_task = cocotb.start_soon(data())
    response_task = cocotb.start_soon(responses())
    await collect_responses(bench, len(writes), errors, "random timing")
    response_task.cancel()
    await address_task
    await data_task
    await hold_responses(bench, False)

    for register, value in writes:
        expected[register.name] = value & register.mask
    compare(expected, await read_all(registers, chosen), errors, "random timing")

    errors += bench.reset_errors
    report(dut, errors)
