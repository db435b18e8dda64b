from cocotb.triggers import Timer


async def assert_before_clock(*resets):
    """Take each active-low reset from high to low before the clock starts."""
    # Verilator starts the pins at random values, and a reset that starts low gives no falling
    # edge, so the flops behind it would keep their random state until the first clock edge.
    for reset in resets:
        reset.value = 1
    await Timer(1, unit="ps")
    for reset in resets:
        reset.value = 0
    await Timer(1, unit="ps")
