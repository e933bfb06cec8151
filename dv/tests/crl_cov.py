# Test plan cover points

from cocotb_coverage.coverage import CoverPoint, coverage_db

FULL_STRB = (1 << 64) - 1

READ_KINDS = ["demand", "prefetch", "length_error"]
WRITE_KINDS = ["full", "partial", "no_strobe", "stash", "length_error"]
OUTCOMES = ["hit", "miss", "wbb", "noalloc", "dropped", "prefetch_hit"]
REVIEW_CASES = [
    "DR-1 evicted read distance 1",
    "DR-1 evicted read distance 2",
    "DR-1 evicted read distance 3",
    "DR-1 back-to-back set misses",
    "DR-2 distance 1",
    "DR-2 distance 2",
    "DR-2 distance 3",
    "DR-2 distance 4",
    "DR-3 read",
    "DR-3 partial write",
    "DR-3 full write",
    "DR-4 read",
    "DR-4 partial write",
    "DR-4 full write",
    "DR-9 latency",
    "DR-10 streaming",
    "DR-12 read",
    "DR-12 full write",
    "R-1 fill before queued hit",
    "R-3 partial write",
    "R-3 full write",
    "secondary miss in WBB",
    "demand hit on in-flight prefetch",
    "TP-1 distance 1",
    "TP-1 distance 2",
    "TP-1 distance 3",
    "TP-1 distance 4",
    "TP-2 hit distance 1",
    "TP-2 hit distance 2",
    "TP-2 hit distance 3",
    "TP-2 hit distance 4",
    "TP-2 error fill invalidate",
    "TP-2 maintenance clean",
    "TP-3 read then write",
    "TP-3 write then read",
    "TP-4 maximum",
    "TP-4 way mask",
    "TP-5 error fill invalidate",
    "replays counted",
]
DR3_KINDS = ["read", "partial", "full"]
PROTOCOL_CASES = [
    "PM-1 victim",
    "PM-1 noalloc",
    "PM-2 second beat held",
    "write merged into prefetch",
]
PARTITION_CASES = [
    "way masks",
    "maximum occupancy",
    "minimum occupancy",
    "stash allocation",
    "stash hit on another partition",
    "mask change in flight",
    "promotion by another partition",
    "prefetch cap",
    "DR-6 maximum",
    "DR-6 minimum",
    "DR-7 reservation",
    "DR-8 tracker share",
    "random invariants",
]


def _read_kind(request):
    if request.length:
        return "length_error"
    return "prefetch" if request.user >> 22 & 1 else "demand"


def _write_kind(request):
    if request.length:
        return "length_error"
    if request.user >> 23 & 1:
        return "stash"
    if request.strb == FULL_STRB:
        return "full"
    return "no_strobe" if request.strb == 0 else "partial"


@CoverPoint("top.read.kind", xf=_read_kind, bins=READ_KINDS)
@CoverPoint("top.read.partition", xf=lambda r: r.user & 0xF, bins=list(range(16)), at_least=1)
def sample_read(request):
    pass


@CoverPoint("top.write.kind", xf=_write_kind, bins=WRITE_KINDS)
def sample_write(request):
    pass


@CoverPoint("top.serial.outcome", xf=lambda kind: kind, bins=OUTCOMES)
def sample_outcome(kind):
    pass


@CoverPoint("top.review.case", xf=lambda case: case, bins=REVIEW_CASES)
def sample_review(case):
    pass


@CoverPoint("top.review.dr3", xf=lambda kind, distance: (kind, distance),
            bins=[(k, d) for k in DR3_KINDS for d in range(5)])
def sample_dr3(kind, distance):
    pass


@CoverPoint("top.protocol.case", xf=lambda case: case, bins=PROTOCOL_CASES)
def sample_protocol(case):
    pass


@CoverPoint("top.protocol.pm3_distance", xf=lambda distance: distance, bins=list(range(21)))
def sample_pm3(distance):
    pass


@CoverPoint("top.reset.first_cycle", xf=lambda channel: channel, bins=["read", "write", "apb"])
def sample_first_cycle(channel):
    pass


@CoverPoint("top.errors.kind", xf=lambda kind: kind,
            bins=["read_length", "write_length", "fill_error", "write_error"])
def sample_error(kind):
    pass


@CoverPoint("top.partition.case", xf=lambda case: case, bins=PARTITION_CASES)
def sample_partition(case):
    pass


PREDICTOR_CASES = ["distant insertion", "scan resistance", "no cross-training", "decrement", "random serial"]
FEEDBACK_CASES = ["strobe", "pollution", "late", "levels", "minimum within two intervals", "no feedback"]
LEVEL_RULES = ["no fills", "low accuracy", "step up", "step down", "hold"]


@CoverPoint("top.predictor.case", xf=lambda case: case, bins=PREDICTOR_CASES)
def sample_predictor(case):
    pass


@CoverPoint("top.predictor.insertion_rrpv", xf=lambda rrpv: rrpv, bins=[2, 3])
def sample_insertion(rrpv):
    pass


@CoverPoint("top.feedback.case", xf=lambda case: case, bins=FEEDBACK_CASES)
def sample_feedback(case):
    pass


@CoverPoint("top.feedback.level_rule", xf=lambda rule: rule, bins=LEVEL_RULES)
def sample_level_rule(rule):
    pass


@CoverPoint("top.feedback.limit", xf=lambda case: case, bins=["step up at maximum", "step down at minimum"])
def sample_feedback_limit(case):
    pass


JOIN_CASES = [
    "join build allocation",
    "join build evicts ordinary line",
    "join ways full read",
    "join ways full write",
    "join ways full prefetch",
    "ordinary hit on join line",
    "join lines survive traffic",
    "join build hit on ordinary line",
    "join maximum occupancy",
    "requester at its maximum",
    "every partition skips join ways",
    "empty join ways kept",
    "random join invariant",
    "disable releases join lines",
    "join build ignored while disabled",
    "enable protects partition lines",
    "join build ignored without join",
]


@CoverPoint("top.join.case", xf=lambda case: case, bins=JOIN_CASES)
def sample_join(case):
    pass


@CoverPoint("top.join.build_outcome", xf=lambda kind: kind, bins=["hit", "miss", "noalloc", "dropped", "prefetch_hit"])
def sample_join_outcome(kind):
    pass


MAINT_COMMANDS = [f"{op} {scope}" for op in ("clean", "invalidate", "flush") for scope in ("line", "partition", "slice")]
MAINT_CASES = ["refused while busy", "refused for scope 3", "refused during init walk", "DONE interrupt", "join release"]


@CoverPoint("top.maint.command", xf=lambda op, scope: f"{op} {scope}", bins=MAINT_COMMANDS)
def sample_maint_command(op, scope):
    pass


@CoverPoint("top.maint.case", xf=lambda case: case, bins=MAINT_CASES)
def sample_maint(case):
    pass


SOAK_OPS = ("clean", "invalidate", "flush")
SOAK_SCOPES = ("line", "partition", "slice")
SOAK_REQUESTS = ("demand", "prefetch", "partial", "full", "stash", "join")
SOAK_CASES = [
    "way mask written with misses in flight",
    "maximum written with misses in flight",
    "join release with dirty lines",
    "demand hit on in-flight prefetch",
    "secondary miss in WBB",
    "start refused while busy",
    "start refused for scope 3",
    "fill error",
    "write error",
    "read length error",
    "write length error",
    "join enable changed",
    "stash partition changed",
    "MSHR reservation changed",
    "weight changed",
    "minimum changed",
]


SOAK_MEETS = [f"{op} {scope} {kind}" for op in SOAK_OPS for scope in SOAK_SCOPES for kind in SOAK_REQUESTS]


# The join bins are filled only where the join partition is built
@CoverPoint("top.soak.maint_meets", xf=lambda op, scope, kind: f"{op} {scope} {kind}", bins=SOAK_MEETS)
def sample_soak_meet(op, scope, kind):
    pass


@CoverPoint("top.soak.case", xf=lambda case: case, bins=SOAK_CASES)
def sample_soak(case):
    pass


def export(directory):
    directory.mkdir(parents=True, exist_ok=True)
    coverage_db.export_to_yaml(str(directory / "coverage.yml"))
