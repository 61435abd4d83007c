"""Waits of queue heads as seen at the pins, against the arbitration bound of the specification."""

from model import timebase as tb

PREFILL_WORDS = 224
# A stream may read further copies of its queue without a grant while it has read fewer words
CHAIN_WORDS = 64
# A grant held behind the copy ahead at its egress waits for at most this many of its words
HELD_WORDS = 4
WORD_BYTES = 16


# The slowest read rate a stream is guaranteed, in words a cycle: a 25G ingress to a 10G egress
# beside two other 10G streams and a full bypass
SLOWEST_READ = 0.1052


def grant_release(max_frame, speeds):
    """Longest time from a grant to the release of its stream: the last words of the copy ahead
    of a held grant, 63 words of further copies of its queue and the longest frame, sent at the
    slowest guaranteed rate, or sent by the slowest egress after its prefill if that takes
    longer."""
    slowest = min(speeds.values())
    chained = CHAIN_WORDS * WORD_BYTES
    sent = int((chained + max_frame + 20) / tb.bytes_per_cycle(slowest)) + 2 + PREFILL_WORDS
    read = round((HELD_WORDS + CHAIN_WORDS - 1 + (max_frame + 31) // WORD_BYTES) / SLOWEST_READ)
    return max(sent, read)


def cycle_bound(num_ports, release):
    """2P x (X + (N - 1) x (X + 2N + 8)) cycles, with N the crossbar ports, CPU included."""
    ports = num_ports + 1
    return 2 * num_ports * (release + (ports - 1) * (release + 2 * ports + 8))


def waits(matcher):
    """(wait in cycles, frames of other ingresses sent meanwhile, copy) of every copy sent.

    A copy becomes a head once it may be sent (L after SOF, or its end when stored) and the
    copy before it in its queue has left, and it waits until its /S/ leaves, so the wait
    includes the egress prefill. Rounds are internal to the arbiter, so we count the frames of
    other ingresses on the same egress instead and check the bound in cycles.
    """
    by_egress = {}
    for copy, frame in matcher.matched:
        by_egress.setdefault(frame.port, []).append((frame.cycle, copy))
    result = []
    for departures in by_egress.values():
        departures.sort(key=lambda item: item[0])
        previous = {}
        for cycle, copy in departures:
            key = (copy.ingress, copy.mc_class)
            if copy.store_after is not None:
                ready = copy.store_after
            else:
                ready = copy.sof_cycle + tb.L_LAUNCH[copy.ingress_speed]
            start = max(ready, previous.get(key, ready))
            previous[key] = cycle
            others = sum(1 for other, other_copy in departures
                         if start < other < cycle and other_copy.ingress != copy.ingress)
            result.append((cycle - start, others, copy))
    return result


def check_bound(tally, matcher, scenario, max_frame):
    speeds = {int(port): pcs["speed"] for port, pcs in scenario["pcs"].items()}
    num_ports = scenario["num_ports"]
    release = grant_release(max_frame, speeds)
    bound = cycle_bound(num_ports, release)
    measured = waits(matcher)
    tally.check("head-wait", bool(measured), "no copy left, so no wait was measured")
    worst = {}
    for wait, others, copy in measured:
        key = (copy.ingress, copy.egress)
        if wait > worst.get(key, (-1,))[0]:
            worst[key] = (wait, others, copy.frame_id)
        tally.check("head-wait", wait <= bound,
                    f"frame {copy.frame_id} {copy.ingress}->{copy.egress} waited {wait} cycles "
                    f"as head, bound {bound}")
    print(f"head wait bound {bound} cycles (grant to release {release} cycles, "
          f"{num_ports} ports)")
    for (ingress, egress), (wait, others, ident) in sorted(worst.items()):
        print(f"  head {ingress}->{egress}: worst wait {wait} cycles, {others} frames of other "
              f"ingresses sent meanwhile (frame {ident})")
    return measured

