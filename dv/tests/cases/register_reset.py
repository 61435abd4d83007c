"""Register reset values, read back in the first cycle after each reset ends."""

from common import new_case
from model import registers as reg

UNMAPPED = (0x0030, 0x0034, 0x00FC, 0x0134, 0x022C, 0x0FFC, 0x3000)


def reset_reads(stimulus, ports, cycle):
    """Every readable register whose reset value is given, the first at the given cycle."""
    addresses = [reg.VERSION] + sorted(reg.GLOBAL_RESET)
    for port in ports:
        addresses += [reg.port_reg(port, offset) for offset in sorted(reg.PORT_RESET)]
    for index, address in enumerate(addresses):
        stimulus.read(address, cycle=cycle if index == 0 else 0)


def build(seed):
    stimulus, rng = new_case("register_reset", 8, seed)
    every_port = range(stimulus.num_ports + 1)
    reset_reads(stimulus, every_port, 0)
    for address in UNMAPPED:
        stimulus.read(address)
    stimulus.read(reg.port_reg(stimulus.num_ports + 1, reg.PORT_CFG))
    stimulus.read(reg.port_reg(0, 0x1C))
    stimulus.write(0x0030, 0x1234)

    # Write and read back
    values = {
        reg.DEVICE_ID: 0xA5, reg.FORWARD_CTRL: 0x9A, reg.CPU_PAGE_LIMIT: 0x11,
        reg.AGING_PERIOD: 0x0BADF00D, reg.CUT_WORDS: 0x155, reg.TB_ADJUST_NS: 0xFFFFFF00,
        reg.TB_INCR_NS: 3, reg.TB_INCR_FRAC: 0x1A6031A6,
    }
    for port in (0, 3, stimulus.num_ports):
        values[reg.port_reg(port, reg.PORT_CFG)] = 0x19
        values[reg.port_reg(port, reg.PORT_MTU)] = 9216
        values[reg.port_reg(port, reg.PORT_RX_COMP)] = 0x00031234
        values[reg.port_reg(port, reg.PORT_TX_COMP)] = 0x00048000
        values[reg.port_reg(port, reg.PORT_VID)] = 0x123
    for address, value in values.items():
        stimulus.write(address, value)
    for address in values:
        stimulus.read(address)
    stimulus.commit()
    for address in values:
        stimulus.read(address)

    # Soft reset of port 2, then its control register right after release
    stimulus.write(reg.port_reg(2, reg.PORT_CTRL), 0x3)
    stimulus.read(reg.port_reg(2, reg.PORT_CTRL))
    stimulus.write(reg.port_reg(2, reg.PORT_CTRL), 0x1)
    stimulus.read(reg.port_reg(2, reg.PORT_CTRL))
    stimulus.read(reg.port_reg(2, reg.PORT_CFG))

    # Block reset, then every register again from the first cycle after it
    stimulus.go()
    stimulus.block_reset(200, length=10)
    reset_reads(stimulus, every_port, 210)
    stimulus.wait_init()
    stimulus.drain = 500
    return stimulus
