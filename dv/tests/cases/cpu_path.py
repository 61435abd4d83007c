"""CPU inject to every port, traps to the CPU, and a CPU that stops reading under traffic."""

from common import configure, frame_cycles, new_case, source, station
from model import packets
from model import registers as reg


def build(seed):
    stimulus, rng = new_case("cpu_path", 8, seed)
    configure(stimulus)
    stimulus.write(reg.FORWARD_CTRL, 0x25 | (1 << 6))
    for port in range(8):
        stimulus.uc_insert(1, packets.mac_bytes(station(port)), port)
    stimulus.go()

    tag = 0
    everyone = (1 << 8) - 1
    for index in range(8):
        size = rng.choice((60, 100, 500, 1514))
        body = packets.test_frame(station(index), packets.mac(0x77), size + 4, 0x5000 + index)
        stimulus.inject(10 + index * 5, everyone if index % 2 == 0 else 1 << index, body)
    cycle = 40
    for ingress in range(8):
        report = packets.igmp_report(source(ingress), 0xE1000000 + ingress, tag)
        stimulus.frame(ingress, cycle, report)
        tag += 1
        stimulus.frame(ingress, cycle + 30, packets.ptp_sync_udp(source(ingress), tag))
        tag += 1

    # CPU stops reading; PTP copies to the CPU pile up while unicast keeps flowing
    stimulus.cpu_ready(0, cycle=2500)
    cycle = 3000
    for step in range(60):
        ingress = step % 8
        egress = (ingress + 1) % 8
        data = packets.test_frame(station(egress), source(ingress), 200, tag)
        stimulus.frame(ingress, cycle, data)
        tag += 1
        # Eight or fewer one-page copies per ingress, well under the CPU page limit
        stimulus.frame(ingress, cycle + 40, packets.ptp_sync_udp(source(ingress), tag))
        tag += 1
        cycle += 2 * frame_cycles(200, 1) + 30
    stimulus.cpu_ready(50, cycle=cycle + 500)
    return stimulus
