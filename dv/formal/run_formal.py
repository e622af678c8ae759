#!/usr/bin/env python3
"""Runs the proofs of dv/formal, then checks that each listed fault breaks its proof.

  run_formal.py [all|proofs|faults|long]

The long step runs the proofs and faulted proofs that CI leaves to make formal-long.
"""
import os
import resource
import shutil
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
OUT = ROOT / os.environ.get("BUILD_DIR", "build") / "formal"
ENV = dict(os.environ, TMPDIR="/tmp")

# Proof file, tasks (None for a file without tasks). The five pairing properties are proved
# together with their lemmas in one run (sync_pairing all), which proves the lemmas once
# instead of five times.
PROOFS = [
    ("sync_pairing", ["taken_offered", "all"]),
    ("msg_guard", [None]),
    ("tio_fifo", [None]),
    ("slot", [None]),
    ("slots", ["one_in_flight", "load_free", "load_held", "clear_in_flight", "drop_cleared",
               "loads_together", "withdrawn_stable", "cover"]),
]

# Runs of the long step (make formal-long): each pairing property alone with its lemmas, the
# proof that the pairing faults break
LONG_PROOFS = [
    ("sync_pairing", ["one_port", "after_report", "ref", "once", "abandoned"]),
]

# Proof files whose faulted proofs run in the long step only, since each takes about three CPU
# minutes. The other steps still run the simulations of those faults.
LONG_FAULT_PROOFS = {"sync_pairing"}

# Deliberate faults, each applied to a copy of rtl/ (or of the harness, for the
# slot faults) and run against the proof
# of the property it must break and against the simulation test, in which the
# named concurrent assertion must fire
FAULTS = [
    ("one_port", "rtl/core/wc_sync_jobs.sv",
     "tx.port_mask = MAX_PORTS'(1) << tx_port;",
     "tx.port_mask = MAX_PORTS'(3) << tx_port;",
     "sync_pairing", "one_port", "s_fup_one_port"),
    ("after_report", "rtl/core/wc_sync_sequencer.sv",
     "job_start_data.sequence_id = rpt.sequence_id;",
     "job_start_data.sequence_id = rpt.sequence_id + 16'd1;",
     "sync_pairing", "after_report", "s_fup_after_report"),
    ("one_step_report", "rtl/core/wc_sync_sequencer.sv",
     "report_ends = rpt.dropped || !rpt.two_step;",
     "report_ends = rpt.dropped;",
     "sync_pairing", "after_report", "s_fup_after_report"),
    ("once", "rtl/core/wc_sync_domains.sv",
     "if (job_port_end[j]) pd_state[job_port[j]][job_domain[j]] <= PD_IDLE;",
     "if (job_port_end[j]) pd_state[job_port[j]][job_domain[j]] <= PD_STAMPED;",
     "sync_pairing", "once", "s_fup_once"),
    ("abandoned", "rtl/core/wc_sync_sequencer.sv",
     ("domain_clear[action_domain] = action inside {ACT_CLEAR, ACT_SYNC_TIMEOUT};",
      "if (action inside {ACT_CLEAR, ACT_SYNC_TIMEOUT, ACT_SYNC, ACT_ORIGIN} ||"),
     ("domain_clear[action_domain] = action inside {ACT_CLEAR};",
      "if (action inside {ACT_CLEAR, ACT_SYNC, ACT_ORIGIN} ||"),
     "sync_pairing", "abandoned", "s_fup_not_abandoned"),
    ("guard_valid", "rtl/core/wc_msg_builder.sv",
     "assign commit_valid = finish && !port_lost && !guard_fail;",
     "assign commit_valid = finish && !port_lost;",
     "msg_guard", None, "s_fup_guard_valid"),
    ("guard_sequence", "rtl/core/wc_msg_builder.sv",
     ("ram_rdata[PD_GUARD_PREV_SEQ+:16] == hold;", "ram_rdata[PD_GUARD_SEQ+:16] == hold;"),
     ("1'b1;", "1'b1;"),
     "msg_guard", None, "s_fup_guard_sequence"),
    ("guard_address", "rtl/core/wc_msg_builder.sv",
     "ADDR_PD_TX: step_addr = ctx_pd_addr(current.port, current.domain, 2'(PD_TX));",
     "ADDR_PD_TX: step_addr = ctx_pd_addr(current.port, current.domain, 2'(PD_FUP_BODY));",
     "msg_guard", None, "s_fup_guard_read"),
    ("fifo_pop_empty", "rtl/core/wc_tio_fifo.sv",
     "if (take) head <= head + PTR_W'(1);",
     "if (pop) head <= head + PTR_W'(1);",
     "tio_fifo", None, "s_watched_data"),
    ("fifo_write_full", "rtl/core/wc_tio_fifo.sv",
     "assign ram_we = in_valid && !full;",
     "assign ram_we = in_valid;",
     "tio_fifo", None, "s_fill"),
    ("fifo_push_unwritten", "rtl/core/wc_tio_fifo.sv",
     "assign push = ram_we && ram_write_grant;",
     "assign push = ram_we;",
     "tio_fifo", None, "s_fill"),
    # The slot faults are planted at the unit ports, in a copy of the harness
    # wrapper, since the slot harnesses are written from the port lists alone
    ("slot_flag_lost", "dv/formal/fv_slot_dut.sv",
     "assign txd_out[m] = txd_wide[7:0];",
     "assign txd_out[m] = txd_wide[7:0] & 8'hFD;",
     "slot", None, "s_empty_slot_falls_back"),
    ("slots_false_report", "dv/formal/fv_slots_dut.sv",
     ".sync_rpt_valid (sync_rpt_valid),",
     ".sync_rpt_valid (1'b1),",
     "slots", "one_in_flight", "s_one_in_flight"),
    ("slots_port_glitch", "dv/formal/fv_slots_dut.sv",
     ".port_up        (port_up),",
     ".port_up        (port_up & {NP{start_ok}}),",
     "slots", "load_held", "s_load_held"),
    ("slots_withdrawn_changed", "dv/formal/fv_slots_dut.sv",
     ("  wc_msg_slots #(", ".slot           (slot),"),
     ("  wc_onestep_slot_t [NP-1:0] slot_raw;\n\n"
      "  for (genvar m = 0; m < NP; m++) begin : g_fault\n"
      "    assign slot[m] = slot_valid[m] ? slot_raw[m] : ~slot_raw[m];\n"
      "  end\n\n  wc_msg_slots #(", ".slot           (slot_raw),"),
     "slots", "withdrawn_stable", "s_withdrawn_stable"),
    ("slots_busy_ignored", "dv/formal/fv_slots_dut.sv",
     ".slot_busy      (slot_busy),",
     ".slot_busy      ('0),",
     "slots", "load_free", "s_load_free"),
    ("slots_clear_extra", "dv/formal/fv_slots_dut.sv",
     ("  wc_msg_slots #(", ".slot_clear     (slot_clear)"),
     ("  logic [NP-1:0] clear_raw;\n\n  assign slot_clear = clear_raw | {NP{req_valid}};\n\n"
      "  wc_msg_slots #(", ".slot_clear     (clear_raw)"),
     "slots", "clear_in_flight", "s_clear_in_flight"),
    ("slots_drop_hidden", "dv/formal/fv_slots_dut.sv",
     ".cpl_dropped    (cpl_dropped),",
     ".cpl_dropped    ('0),",
     "slots", "drop_cleared", "s_drop_cleared"),
]

SIM_SEEDS = [2, 3]

# Statuses that sby writes; anything else is an unparsed result
STATUSES = ("PASS", "FAIL", "UNKNOWN", "ERROR", "TIMEOUT")

# Wall-clock limit of one sby run, after which it counts as undecided. The Sync
# pairing proofs took up to 1,530 s of wall time beside the rest of CI.
SBY_LIMIT = 3600

TOOLS = ("sby", "yosys", "yosys-abc", "yices-smt2", "bitwuzla")

# The simulator runs each property as SVA; its binding says whether it is installed
SIM_CHECK = ROOT / "tools" / "sim_check.sh"

# A proof that fails and is listed here by name is reported but does not fail the run
KNOWN = ROOT / "dv" / "known_issues.list"


def known_issues():
    if not KNOWN.exists():
        return set()
    return {line.split()[0] for line in KNOWN.read_text().splitlines()
            if line.strip() and not line.startswith("#")}

# Simulation test of each proof file
SIMS = {
    "sync_pairing": ("dv/formal/tb.f", "tb_fv_sync"),
    "msg_guard": ("dv/formal/tb_guard.f", "tb_fv_guard"),
    "tio_fifo": ("dv/formal/tb_tio_fifo.f", "tb_fv_tio_fifo"),
    "slot": ("dv/formal/tb_slot.f", "tb_fv_slot"),
    "slots": ("dv/formal/tb_slots.f", "tb_fv_slots"),
}


def run_sby(cwd, sby, task, workdir):
    cmd = ["sby", "-f", "-d", str(workdir), f"dv/formal/{sby}.sby"] + ([task] if task else [])
    start = time.time()
    with open(str(workdir) + ".log", "w") as log:
        try:
            subprocess.run(cmd, cwd=cwd, env=ENV, stdout=log, stderr=subprocess.STDOUT,
                           timeout=SBY_LIMIT)
        except subprocess.TimeoutExpired:
            return "TIMEOUT", time.time() - start
    return read_status(workdir, str(workdir) + ".log"), time.time() - start


def read_status(workdir, log_path):
    """The status file and the closing line of the log must agree, or the run counts as an error."""
    status_file = Path(workdir) / "status"
    if not status_file.exists():
        return "ERROR"
    words = status_file.read_text().split()
    status = words[0] if words else "UNPARSED"
    if status not in STATUSES:
        return "UNPARSED"
    done = [line for line in Path(log_path).read_text().splitlines() if "DONE (" in line]
    if status == "PASS" and not (done and "DONE (PASS, rc=0)" in done[-1]):
        return "UNPARSED"
    return status


def proof(item):
    sby, task = item
    name = f"{sby}_{task}" if task else sby
    return name, *run_sby(ROOT, sby, task, OUT / name)


def fault(row, prove=True):
    name, path, old, new, sby, task, sva = row
    copy = OUT / "faults" / name
    shutil.rmtree(copy, ignore_errors=True)
    copy.mkdir(parents=True)
    shutil.copytree(ROOT / "rtl", copy / "rtl")
    shutil.copytree(ROOT / "dv" / "formal", copy / "dv" / "formal")
    for entry in (ROOT / "dv").iterdir():
        if entry.name != "formal":
            (copy / "dv" / entry.name).symlink_to(entry)
    (copy / "tools").symlink_to(ROOT / "tools")
    text = (copy / path).read_text()
    olds, news = (old, new) if isinstance(old, tuple) else ((old,), (new,))
    for old_text, new_text in zip(olds, news):
        if text.count(old_text) != 1:
            return name, "NOT APPLIED", ""
        text = text.replace(old_text, new_text)
    (copy / path).write_text(text)
    status = run_sby(copy, sby, task, copy / "proof")[0] if prove else "LONG"
    sims = ""
    if sva:
        caught = 0
        for seed in SIM_SEEDS:
            log = copy / f"sim.s{seed}.log"
            filelist, top = SIMS[sby]
            result = subprocess.run(["tools/sim_run.sh", filelist, top, str(seed), str(log)],
                                    cwd=copy)
            if result.returncode != 0 and f".{sva}" in log.read_text():
                caught += 1
        sims = f"{caught}/{len(SIM_SEEDS)} simulations fail"
    return name, status, sims


def main():
    what = sys.argv[1] if len(sys.argv) > 1 else "all"
    if what not in ("all", "proofs", "faults", "long"):
        print(f"formal: unknown step {what}")
        return 1
    missing = [tool for tool in TOOLS if shutil.which(tool) is None]
    if subprocess.run([str(SIM_CHECK)], stdout=subprocess.DEVNULL).returncode != 0:
        missing.append("simulator")
    if missing:
        print(f"formal: missing {' '.join(missing)}, nothing proved")
        return 1
    OUT.mkdir(parents=True, exist_ok=True)
    jobs = int(os.environ.get("JOBS", os.cpu_count() or 4))
    failures = 0
    start = time.time()

    if what in ("all", "proofs", "long"):
        items = [(sby, task) for sby, tasks in (LONG_PROOFS if what == "long" else PROOFS)
                 for task in tasks]
        known = known_issues()
        with ThreadPoolExecutor(jobs) as pool:
            for name, status, seconds in pool.map(proof, items):
                listed = status == "FAIL" and name in known
                note = "  known issue" if listed else ""
                print(f"proof {name:28s} {status:8s} {seconds:6.0f} s{note}")
                failures += status != "PASS" and not listed

    if what in ("all", "faults", "long"):
        if what == "long":
            rows = [(row, True) for row in FAULTS if row[4] in LONG_FAULT_PROOFS]
        else:
            rows = [(row, row[4] not in LONG_FAULT_PROOFS) for row in FAULTS]
        with ThreadPoolExecutor(jobs) as pool:
            for name, status, sims in pool.map(lambda item: fault(*item), rows):
                broken = status in ("FAIL", "UNKNOWN", "LONG")
                print(f"fault {name:28s} proof {status:8s} {sims}")
                failures += not broken or (sims != "" and not sims.startswith(f"{len(SIM_SEEDS)}/"))

    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    print(f"formal: {failures} failing, {time.time() - start:.0f} s, "
          f"CPU {usage.ru_utime + usage.ru_stime:.0f} s with {jobs} jobs")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
