"""Random frames with the time base stopped (increment 0), then advancing 2^-32 ns a cycle.

Every frame of the first half takes the same ingress stamp, and of the second half nearly so.
Four 25G ports with trailers and PTP correction each send frames of random size and gap to
the next port, and one port stores and forwards, so copies leave both through the bypass and
from the buffer. Each egress has one source, so that the model knows every departure. Every
copy, its trailer, the counters and the order are checked through the model. Before the
transfer checker stopped telling frames apart by their stamp alone, this case failed only by
its assertions (a_transfer_word_count, a_transfer_ends and others that follow from a wrong
record).
"""

from common import COUNTERS, configure, frame_cycles, new_case, source, station
from common import unicast_entries
from model import packets
from model import registers as reg

LENGTH = 16000
LOAD = 0.4
SIZES = (64, 65, 128, 300, 700, 1518)
STORED_PORT = 3


def build(seed=1):
    stimulus, rng = new_case("timebase_frozen", 4, seed)
    per_port = {port: {"trailer": 1 + port % 2, "ptp": 1} for port in range(stimulus.num_ports)}
    per_port[STORED_PORT]["cut"] = 0
    configure(stimulus, per_port=per_port)
    unicast_entries(stimulus, range(stimulus.num_ports))
    stimulus.write(reg.TB_INCR_NS, 0)
    stimulus.write(reg.TB_INCR_FRAC, 0)
    stimulus.go()
    stimulus.write(reg.TB_INCR_FRAC, 1, cycle=LENGTH // 2)

    tag = 0
    for ingress in range(stimulus.num_ports):
        speed = stimulus.pcs[ingress]["speed"]
        cycle = 20 + rng.randrange(40)
        while cycle < LENGTH:
            size = rng.choice(SIZES)
            egress = (ingress + 1) % stimulus.num_ports
            data = packets.test_frame(station(egress), source(ingress), size, tag)
            stimulus.frame(ingress, cycle, data, lane=rng.choice((0, 8)))
            tag += 1
            cycle += int(frame_cycles(size, speed) / LOAD) + rng.randrange(8)
    stimulus.read_counters(range(stimulus.num_ports), COUNTERS, cycle=LENGTH + 6000)
    # Runs on past a fired assertion, so that the output checks still judge the whole run
    stimulus.notes["error_limit"] = 100_000
    return stimulus
