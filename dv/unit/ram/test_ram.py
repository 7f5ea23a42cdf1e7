"""RAM wrappers built from macro models against the behavioral build."""

import os
import re
import shlex
import subprocess
import sys
import xml.etree.ElementTree as ET
from pathlib import Path

import pytest

ROOT = Path(__file__).resolve().parents[3]
HERE = Path(__file__).resolve().parent
BUILD = ROOT / os.environ.get("RAM_BUILD", "build/unit/ram")
SEED = os.environ.get("SEED", "1")


def make_value(expression):
    """Expand an expression of the tools make include."""
    script = (
        f"VENV_PYTHON := {sys.executable}\n"
        "include tools/tools.mk\n"
        f"show:\n\t@echo '{expression}'\n"
    )
    result = subprocess.run(
        ["make", "--no-print-directory", "-s", "-f", "-", "show"],
        input=script,
        capture_output=True,
        text=True,
        cwd=ROOT,
        check=True,
    )
    return result.stdout.strip()


def cocotb_config(option):
    result = subprocess.run(
        [sys.executable, "-m", "cocotb_tools.config", option],
        capture_output=True,
        text=True,
        check=True,
    )
    return result.stdout.strip()


def simulate(name, macros):
    run = BUILD / name
    run.mkdir(parents=True, exist_ok=True)
    files = ["+incdir+rtl/include", "-f rtl/lib/lib.f", "-f rtl/lib/lib_chk.f"]
    if macros:
        files += ["+define+CVY_MACROS", "-f dv/models/models.f"]
    files.append(str((HERE / "tb_wrappers.sv").relative_to(ROOT)))
    (run / "files.f").write_text("\n".join(files) + "\n")

    command = make_value(f"$(call sim_cocotb,tb_wrappers,{run / 'files.f'},{SEED})")
    env = dict(os.environ)
    env.update(
        COCOTB_TOPLEVEL="tb_wrappers",
        COCOTB_TEST_MODULES="ram_checks",
        COCOTB_RESULTS_FILE=str(run / "results.xml"),
        COCOTB_RANDOM_SEED=SEED,
        PYGPI_PYTHON_BIN=cocotb_config("--python-bin"),
        GPI_USERS=f"{cocotb_config('--libpython')};{cocotb_config('--pygpi-entry-point')}",
        PYTHONPATH=str(HERE),
        RAM_MACROS="1" if macros else "0",
        RAM_TRACE=str(run / "trace.txt"),
    )
    with open(run / "sim.log", "w") as log:
        subprocess.run(shlex.split(command), cwd=ROOT, env=env, stdout=log, stderr=subprocess.STDOUT, timeout=900)

    # a run counts only with results for every test and a clean log
    results = run / "results.xml"
    assert results.is_file(), f"{name}: no results, see {run / 'sim.log'}"
    cases = list(ET.parse(results).getroot().iter("testcase"))
    assert len(cases) == 2, f"{name}: {len(cases)} tests ran"
    for case in cases:
        failed = case.find("failure") is not None or case.find("error") is not None
        assert not failed, f"{name}: {case.get('name')} failed, see {run / 'sim.log'}"
    pattern = re.compile(make_value("$(SIM_ERROR_PATTERN)"), re.MULTILINE)
    errors = pattern.findall((run / "sim.log").read_text())
    assert not errors, f"{name}: {len(errors)} errors in {run / 'sim.log'}"
    return (run / "trace.txt").read_text().splitlines()


@pytest.fixture(scope="module")
def traces():
    return {"array": simulate("array", False), "macro": simulate("macro", True)}


def test_behavioral_build(traces):
    assert len(traces["array"]) > 1000


def test_macro_build(traces):
    assert len(traces["macro"]) == len(traces["array"])


def test_builds_agree(traces):
    compared = 0
    for cycle, (array, macro) in enumerate(zip(traces["array"], traces["macro"])):
        for port, (left, right) in enumerate(zip(array.split(), macro.split())):
            if "x" in (left, right):
                continue
            compared += 1
            assert left == right, f"cycle {cycle}, port {port}: {left} against {right}"
    assert compared > 10000, f"only {compared} known reads compared"
