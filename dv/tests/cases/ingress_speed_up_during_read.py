"""The commit of ingress_speed_up_read lands just after both copies have begun their reads."""

from ingress_speed_up_read import build_commit

# Both held egresses free at about cycle 980
COMMIT_CYCLE = 1000


def build(seed):
    return build_commit(seed, "ingress_speed_up_during_read", COMMIT_CYCLE)
