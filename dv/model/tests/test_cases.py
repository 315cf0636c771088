# Case writer end to end

import glob
import heapq
import os

import pytest

from ctr_model.cases import CASE_DIR, load_case, run_case, write_outputs


# Cases the model refuses, each with its reason; listed as known issues
UNPREDICTABLE = {}


def case_names():
    return sorted(os.path.basename(path)[:-5] for path in glob.glob(os.path.join(CASE_DIR, "*.json")))


def case_params():
    return [pytest.param(name, marks=pytest.mark.xfail(reason=UNPREDICTABLE[name], strict=True))
            if name in UNPREDICTABLE else name for name in case_names()]


@pytest.mark.parametrize("name", case_params())
def test_case_is_predictable(name, tmp_path):
    print(f"cases: {name}")
    case = load_case(name)
    assert case.get("title") and case.get("purpose")
    result = run_case(case, log=lambda *args: None)
    write_outputs(result, str(tmp_path))
    script = (tmp_path / "script.txt").read_text().splitlines()
    indices = [int(line.split()[0]) for line in script]
    assert indices == sorted(indices)
    assert script[-1].split()[1] == "END"
    expected = (tmp_path / "expected.txt").read_text().splitlines()
    kinds = {line.split()[0] for line in expected}
    assert kinds <= {"REC", "HEAD", "DROPS", "MASK"}
    assert sum(1 for line in expected if line.startswith("HEAD")) == 4
    for line in expected:
        if line.startswith("REC"):
            words = line.split()[3:]
            assert len(words) == 4 and all(len(word) == 16 for word in words)
    samples = (tmp_path / "samples.hex").read_text().split()
    assert len(samples) == case["samples"]
    assert all(int(word, 16) & 0xF000F000 == 0 for word in samples[:5000])


def test_case_output_is_repeatable(tmp_path):
    print("cases: two runs of one case give the same files")
    outputs = []
    for run in range(2):
        result = run_case(load_case("track_warm"), log=lambda *args: None)
        folder = tmp_path / str(run)
        write_outputs(result, str(folder))
        outputs.append([(folder / name).read_text() for name in ("samples.hex", "script.txt", "expected.txt")])
    assert outputs[0] == outputs[1]


def test_case_with_illegal_settings_is_refused():
    print("cases: a channel setting the registers refuse stops the case writer")
    case = load_case("track_warm")
    case["channels"][0]["offsets"] = 9
    with pytest.raises(ValueError):
        run_case(case, log=lambda *args: None)
    case = load_case("track_warm")
    case["sources"][0]["period"] = 32767
    with pytest.raises(ValueError):
        run_case(case, log=lambda *args: None)


def test_waiting_job_keeps_its_due_time(monkeypatch):
    print("cases: a job that waits for the engine is stamped with its due time, which decides its window")
    from ctr_model.constants import CYCLES_PER_SAMPLE
    from ctr_model.fixed import HANDOFF_TRACK_JOBS, VERIFY_CYCLES, ChipModel
    case = load_case("handoff_behind_engine_job")
    model = run_case(case, log=lambda *args: None)["model"]
    ahead, job = [item for item in model.finished if item.channel in (3, 4)][:2]
    assert (ahead.channel, job.channel) == (3, 4)
    assert job.joined[1] < ahead.start[0] + ahead.cycles
    assert job.start[0] >= ahead.start[0] + ahead.cycles
    assert job.formed[1] < CYCLES_PER_SAMPLE * job.due and job.handoff_time == (job.due, job.due)
    seq = [report.handoff_seq for report in model.reports if report.channel == 4][0]

    # Stamp the same hand-off with the specification's bound for a job queued behind one engine job
    bound = job.due + (ahead.cycles + HANDOFF_TRACK_JOBS * VERIFY_CYCLES * job.verify) // CYCLES_PER_SAMPLE
    original = ChipModel._result

    def form_at_bound(self, item):
        original(self, item)
        if item.channel == 4:
            item.formed = item.report = (CYCLES_PER_SAMPLE * bound, CYCLES_PER_SAMPLE * bound)
            self.timers = [(bound + 1, *entry[1:]) if entry[3] is item else entry for entry in self.timers]
            heapq.heapify(self.timers)

    monkeypatch.setattr(ChipModel, "_result", form_at_bound)
    case["events"] = []
    late = run_case(case, log=lambda *args: None)["model"]
    assert [report.handoff_seq for report in late.reports if report.channel == 4][0] == seq + 1


def test_crossing_check_fails_without_a_crossing():
    print("cases: the crossing check stops a case whose Doppler keeps its sign")
    from ctr_model.cases import CaseCheckFailed
    case = load_case("track_warm")
    source = case["sources"][0]["name"]
    case["expect"] = [{"kind": "doppler_crossing", "channel": case["channels"][0]["channel"], "source": source}]
    with pytest.raises(CaseCheckFailed):
        run_case(case, log=lambda *args: None)


def test_capture_check_needs_the_load_and_the_capture(monkeypatch):
    print("cases: the capture check stops a case without its tracking load or whose window is skipped")
    from ctr_model.cases import CaseCheckFailed
    from ctr_model import tracking
    case = load_case("capture_behind_tracking_load")
    case["channels"] = [item for item in case["channels"] if item["channel"] >= 12]
    with pytest.raises(CaseCheckFailed, match="tracking windows close"):
        run_case(case, log=lambda *args: None)

    # Without the snapshot guard in the settling test the window after the load is skipped for its epoch
    monkeypatch.setattr(tracking, "guard_rows", lambda decim: 0)
    case = load_case("capture_behind_tracking_load")
    case["events"] = [event for event in case["events"] if event["kind"] == "mgmt"]
    with pytest.raises(CaseCheckFailed, match="snapshot epoch"):
        run_case(case, log=lambda *args: None)


def test_refill_check_needs_the_most_passes_and_the_mark():
    print("cases: the refill check stops a case with fewer windows that cannot settle or a wrong mark")
    from ctr_model.cases import CaseCheckFailed
    case = load_case("refill_after_enable")
    case["channels"][0]["start"] += 32768
    with pytest.raises(CaseCheckFailed, match="cannot settle"):
        run_case(case, log=lambda *args: None)
    case = load_case("refill_after_enable")
    case["expect"][2]["marked"] = False
    with pytest.raises(CaseCheckFailed, match="marked"):
        run_case(case, log=lambda *args: None)


def test_catch_up_check_needs_the_moved_epoch(monkeypatch):
    print("cases: the catch-up check stops a case whose epoch does not move after a result")
    from ctr_model.cases import CaseCheckFailed
    from ctr_model import tracking
    case = load_case("catch_up_after_result")
    case["expect"][1]["passes"] = 3
    with pytest.raises(CaseCheckFailed, match="cannot settle"):
        run_case(case, log=lambda *args: None)

    # With the epoch left where the first window put it, channel 4 opens window 258
    monkeypatch.setattr(tracking, "LEAD_STEP", 0)
    case = load_case("catch_up_after_result")
    case["expect"] = case["expect"][1:2]
    with pytest.raises(CaseCheckFailed, match="cannot settle"):
        run_case(case, log=lambda *args: None)


def test_window_opened_after_its_start_needs_a_known_first_output():
    print("cases: a window opened after its start stops the case when an output meets the open")
    from ctr_model.dma import CaseHazard
    case = load_case("catch_up_after_result")
    for channel in case["channels"]:
        channel["enable_at"] = 16
    with pytest.raises(CaseHazard, match="before its open"):
        run_case(case, log=lambda *args: None)


def test_catch_up_under_backpressure_is_refused():
    print("cases: windows that cannot settle on a client with backpressure stop the case writer")
    from ctr_model.dma import CaseHazard
    case = load_case("refill_after_enable")
    case["axi"] = [{"client": 1, "b_latency": 600}]
    with pytest.raises(CaseHazard, match="may be held"):
        run_case(case, log=lambda *args: None)
    case = load_case("refill_after_enable")
    case["axi"] = [{"client": 3, "b_latency": 0, "aw_stall_max": 40}]
    with pytest.raises(CaseHazard, match="may be held"):
        run_case(case, log=lambda *args: None)

    # Backpressure on a client without such windows leaves the case predictable
    case = load_case("refill_after_enable")
    case["axi"] = [{"client": 3, "b_latency": 600}]
    run_case(case, log=lambda *args: None)


def test_catch_up_beside_many_queued_records_is_refused(monkeypatch):
    print("cases: a catch-up record that can queue behind too many others without backpressure stops the case writer")
    from ctr_model import cases
    from ctr_model.dma import CaseHazard
    case = load_case("refill_after_enable")
    run_case(case, log=lambda *args: None)

    # The three catch-ups run side by side, so each record can queue behind two others
    monkeypatch.setattr(cases, "HOLD_FREE_AHEAD", 1)
    with pytest.raises(CaseHazard, match="can queue behind 2 records"):
        run_case(case, log=lambda *args: None)


def test_catch_up_beside_a_record_of_its_client_is_refused():
    print("cases: catch-up records of two channels of one client, written in an unknown order, stop the case writer")
    from ctr_model.dma import CaseHazard
    case = load_case("refill_after_enable")
    case["channels"][1]["client"] = 0
    with pytest.raises(CaseHazard, match="a record of channel 4 of the same client"):
        run_case(case, log=lambda *args: None)


def test_disable_while_the_last_record_can_be_queued_is_refused():
    print("cases: a disable that can wait for the channel's last record stops the case writer")
    from ctr_model.dma import CaseHazard

    def disabled_at(at, axi=()):
        case = load_case("retune_open_window")
        case["events"][-1]["at"] = at
        case["axi"] = list(axi)
        return case

    # Window 2 of channel 6 closes at 94,958, and its result can be taken up to 3,207 samples later
    run_case(disabled_at(100_000), log=lambda *args: None)
    with pytest.raises(CaseHazard, match="disable of channel 6 at 96000"):
        run_case(disabled_at(96_000), log=lambda *args: None)

    # With backpressure the record can stay queued for the bus bound, 12,325 samples more
    slow = [{"client": 0, "b_latency": 2000, "aw_stall_max": 500, "w_stall_max": 500}]
    with pytest.raises(CaseHazard, match="disable of channel 6 at 100000"):
        run_case(disabled_at(100_000, slow), log=lambda *args: None)
    run_case(disabled_at(118_000, slow), log=lambda *args: None)

    # Settings beyond the bus bound leave the wait unbounded
    beyond = [{"client": 0, "b_latency": 4000}]
    with pytest.raises(CaseHazard, match="break"):
        run_case(disabled_at(118_000, beyond), log=lambda *args: None)
