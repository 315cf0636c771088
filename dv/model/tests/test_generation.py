# Work of an old generation after its 4-bit value has come round

import copy

from ctr_model import regs
from ctr_model.cases import load_case, run_case
from ctr_model.constants import CYCLES_PER_SAMPLE, LOCK_ACQUIRING

CHANNEL = 9
CLIENT = 1
RESTARTS = 8
SPACING = 120
ENABLE_AFTER = 60


def control_case():
    case = copy.deepcopy(load_case("generation_control"))
    case["samples"] = 60000
    case["events"] = []
    return case


def add_restarts(case, first):
    """Disable and enable the channel eight times from sample first, sixteen generation changes."""
    for round_ in range(RESTARTS):
        at = first + round_ * SPACING
        for when, value in ((at, 0), (at + ENABLE_AFTER, 1)):
            case["events"].append({"at": when, "kind": "channel", "client": CLIENT, "channel": CHANNEL,
                                   "reg": "CTRL", "value": value})
    return first + (RESTARTS - 1) * SPACING + ENABLE_AFTER


def first_job(model, channel):
    return next(job for job in model.finished if job.channel == channel)


def check_acquiring(model, channel, starts):
    records = [record for record in model.records if record.channel == channel]
    assert sum(1 for record in records if record.seq == 0) == starts
    assert all(record.lock_state == LOCK_ACQUIRING for record in records)


def test_running_job_after_sixteen_generation_changes_is_not_found():
    print("generation: a job that runs while its channel restarts eight times is reported not found, unchecked")
    case = control_case()
    job = first_job(run_case(copy.deepcopy(case), log=lambda *args: None)["model"], CHANNEL)
    first = job.start[1] // CYCLES_PER_SAMPLE + 16
    last = add_restarts(case, first)
    assert last < job.valid[0] // CYCLES_PER_SAMPLE - 300

    model = run_case(case, log=lambda *args: None)["model"]
    report = next(report for report in model.reports if report.channel == CHANNEL)
    job = first_job(model, CHANNEL)
    chan = model.bank.channels[CHANNEL]
    assert not report.found and report.handoff_seq == 0 and report.peaks
    assert report.generation & 0xF == chan.generation & 0xF and report.generation != chan.generation
    assert job.formed[0] - job.valid[0] < 1419
    assert chan.pending_handoff is None
    check_acquiring(model, CHANNEL, RESTARTS + 1)


def test_queued_job_after_sixteen_generation_changes_is_discarded():
    print("generation: a job queued behind others while its channel restarts eight times never runs")
    case = control_case()
    ahead = [5, 6, 7, 8]

    # Give the client every slot, lowering the other quotas first
    for client in (0, 2, 3, 1):
        case["events"].append({"at": 1, "kind": "mgmt", "addr": regs.slot_quota(client),
                               "value": 8 if client == CLIENT else 0})
    spec = next(item for item in case["channels"] if item["channel"] == CHANNEL)
    for rows, channel in zip(range(len(ahead), 0, -1), ahead):
        other = copy.deepcopy(spec)
        other["channel"] = channel
        other["start_error"] = -64 * rows
        other["acq"]["verify"] = 0
        case["channels"].append(other)
    base = run_case(copy.deepcopy(case), log=lambda *args: None)["model"]
    queued = first_job(base, CHANNEL).joined[1] // CYCLES_PER_SAMPLE + 16
    last = add_restarts(case, queued)
    assert last < first_job(base, ahead[1]).valid[0] // CYCLES_PER_SAMPLE

    model = run_case(case, log=lambda *args: None)["model"]
    assert all(job.channel != CHANNEL for job in model.finished)
    assert not any(report.channel == CHANNEL for report in model.reports)
    assert sorted(report.channel for report in model.reports) == ahead
    assert not any(report.found for report in model.reports)
    assert model.bank.channels[CHANNEL].pending_handoff is None
    check_acquiring(model, CHANNEL, RESTARTS + 1)
