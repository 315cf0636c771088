# Case writer end to end

import glob
import os

import pytest

from ctr_model.cases import CASE_DIR, load_case, run_case, write_outputs


# Cases the model refuses, each with its reason; listed as known issues
UNPREDICTABLE = {
    "sched_cold_quota": "jobs of one client queue for the engine behind each other, "
                        "and the model does not predict when a queued job starts",
}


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
