#!/usr/bin/env python3
# =============================================================================
# check.py : checks of one case against the model
# =============================================================================

import json
import os
import sys
import traceback

import numpy as np

import bittrue as bt
import dc_select as ds
import numerology as nm
import records as rc
import registers as rg
import rx_float as rf

# Search checks: ACQ_STATE of SEARCH, samples allowed past the hold-off for the
# detection to be reported, the search budget of the fine engine and the
# polling period's slack
SEARCH_STATE  = 3
DETECT_MARGIN = 64
SEARCH_BUDGET = rf.SEARCH_CYCLES
POLL_SLACK    = 128

# Block kind of a flush in the FFT record
FLUSH_KIND = 2

# Applied fraction: spacings of one register unit, the default tolerance of the
# reported total eps_int + EPS_APPLIED, and the cyclic-prefix peak against the
# centre of its search
EPS_UNIT      = 1.0 / 65536
EPS_TOTAL_TOL = 0.05
CENTRE_LAG    = nm.N - 1

# Loop frequency: first data window that a loop update must reach, and the NCO
# frequency unit in subcarrier spacings (2^-32 turns per sample)
FIRST_LOOP_WINDOW = 4
FREQ_UNIT         = nm.N / 2.0 ** 32

# Back end: estimator cycles allowed per data symbol
SYMBOL_CYCLES = 4096


class Checker:
    def __init__(self, outdir):
        self.outdir = outdir
        self.passed = 0
        self.failed = 0
        self.cache = {}

    # -------------------------------------------------------------------------
    # Reporting
    # -------------------------------------------------------------------------
    def result(self, name, ok, detail=""):
        if ok:
            self.passed += 1
        else:
            self.failed += 1
        print(f"{'PASS' if ok else 'FAIL'} {name}{': ' + detail if detail else ''}")

    def guarded(self, name, function, *args):
        try:
            function(*args)
        except rc.RecordError as error:
            self.result(name, False, str(error))
        except Exception as error:
            traceback.print_exc()
            self.result(name, False, f"check raised {type(error).__name__}: {error}")

    # -------------------------------------------------------------------------
    # Inputs
    # -------------------------------------------------------------------------
    def load(self, key, loader):
        if key not in self.cache:
            self.cache[key] = loader()
        return self.cache[key]

    def apb(self):
        return self.load("apb", lambda: rc.read_apb(self.outdir))

    def beats(self):
        return self.load("llr", lambda: rc.read_llr(self.outdir))

    def eq(self):
        return self.load("eq", lambda: rc.read_eq(self.outdir))

    def rf(self):
        def loader():
            path = rc.path_of(self.outdir, "rec_rf.txt")
            if not os.path.exists(path):
                raise rc.RecordError("rec_rf.txt missing")
            return rf.load_rec_rf(path)
        return self.load("rf", loader)

    def dut_base(self):
        """Stim index of the block's sample 0 after a RESET step of the program."""
        def loader():
            estimate = int(self.truth.get("dut_base", 0))
            if estimate == 0:
                return 0
            rises = [cycle for cycle, level in rc.read_reset(self.outdir) if level == "high"]
            if not rises:
                raise rc.RecordError("rec_reset.txt missing or without a reset release")
            rec = self.rf()
            later = np.nonzero(rec["cycle"] > rises[-1] + 1)[0]
            if later.size == 0:
                raise rc.RecordError("no strobe after the last reset")
            return int(rec["sample"][later[0]])
        return self.load("dut_base", loader)

    def after_cycle(self, job):
        """Records of a job pushed after a reset start after the last reset."""
        if not job.get("after_reset"):
            return -1
        rises = [cycle for cycle, level in rc.read_reset(self.outdir) if level == "high"]
        if not rises:
            raise rc.RecordError("rec_reset.txt has no reset release")
        return rises[-1]

    # -------------------------------------------------------------------------
    # Jobs and packets
    # -------------------------------------------------------------------------
    def expected_jobs(self):
        return [(job, self.outcome(job)) for job in self.case["jobs"]]

    def outcome(self, job):
        """A job that may lose its burst at a limit (expect "either") counts as received
        when a packet opens with its tag, and as timed out otherwise. A job expected to
        receive its burst times out when the model finds no DC estimate free of the
        burst's samples for its detection and receives no later one."""
        expect = nm.expected_outcome(job)
        if expect == "burst" and self.without_estimate(job):
            return "timeout"
        if expect != "either":
            return expect
        shared = [j for j in self.case["jobs"] if j is not job and j.get("tag") == job.get("tag")]
        if job.get("tag") is None or shared:
            raise ValueError(f"job {job['index']} expects either outcome but its tag is not unique")
        opened = any(beat["job_first"] and beat["tag"] == job["tag"] for beat in self.beats())
        return "burst" if opened else "timeout"

    def without_estimate(self, job):
        """The float model with the rule's estimates ends a detection of the job's
        window as a false alarm for lack of an estimate and accepts no burst there."""
        def loader():
            syncs = self.float_receptions()
            failed = [o for o in self.float_outcomes()
                      if o.get("job") == job["index"] and o["reason"] == "estimate"]
            lost = bool(failed) and syncs[job["index"]] is None
            if lost:
                peaks = ", ".join(str(o["t0"] + self.rf_base()) for o in failed)
                print(f"INFO job {job['index']}: no DC estimate ends before the cyclic prefix "
                      f"of the detections at {peaks}, so the job is expected to time out")
            return lost
        return self.load(("without_estimate", job["index"]), loader)

    def occurrence(self, job, outcomes):
        """How many earlier jobs with these outcomes carry the same tag (tags wrap at 8)."""
        count = 0
        for other, expect in self.expected_jobs():
            if other["index"] == job["index"]:
                return count
            if expect in outcomes and other.get("tag") == job.get("tag") and \
                    other.get("after_reset") == job.get("after_reset"):
                count += 1
        return count

    def burst_of(self, job):
        for burst in self.truth["bursts"]:
            if burst["index"] == job.get("burst"):
                return burst
        return None

    def packets(self):
        def loader():
            groups = []
            for beat in self.beats():
                if beat["job_first"] or not groups:
                    groups.append([])
                groups[-1].append(beat)
            return groups
        return self.load("packets", loader)

    def packet_of(self, job):
        llr_jobs = [j for j, e in self.expected_jobs() if e in nm.LLR_OUTCOMES]
        position = [j["index"] for j in llr_jobs].index(job["index"])
        groups = self.packets()
        return groups[position] if position < len(groups) else None

    def decided_eps_int(self, job, burst):
        """The burst's eps_int as reported. The offset is the total EPS_INT + EPS_APPLIED,
        and a fraction near one half may be applied past it, so a reported eps_int one
        step from the truth's is taken when the reported total matches the truth."""
        if job.get("tag") is None:
            return burst["eps_int"]
        _, syncs, _ = self.apb()
        after = self.after_cycle(job)
        found = [s for s in syncs if s["tag"] == job["tag"] and s["cycle"] > after]
        nth = self.occurrence(job, nm.SYNC_OUTCOMES)
        if len(found) <= nth or not found[nth]["eps_int_valid"] or \
                "eps_applied" not in found[nth]:
            return burst["eps_int"]
        status = found[nth]
        if self.total_matches(status["eps_int"], status["eps_applied"] * EPS_UNIT, burst):
            return status["eps_int"]
        return burst["eps_int"]

    def total_matches(self, eps_int, eps_applied, burst):
        """eps_int within one step of the truth's, and the total within EPS_TOTAL_TOL."""
        step = (eps_int - burst["eps_int"] + nm.N // 2) % nm.N - nm.N // 2
        total = eps_int + eps_applied
        error = (total - burst["eps_int"] - burst["eps_frac"] + nm.N / 2) % nm.N - nm.N / 2
        return abs(step) <= 1 and abs(error) <= EPS_TOTAL_TOL

    def bits_per_sc(self, job):
        return nm.BITS_PER_MCS[int(job["mcs"])]

    def symbols_of(self, packet, job):
        """Splits a packet into symbols by SYM_FIRST."""
        symbols = []
        for beat in packet:
            if beat["sym_first"] or not symbols:
                symbols.append([])
            symbols[-1].append(beat)
        return symbols

    # -------------------------------------------------------------------------
    # SYNC status
    # -------------------------------------------------------------------------
    def check_sync(self, options):
        _, syncs, _ = self.apb()
        tolerance = options.get("timing_tol", 2)
        low, high = (-tolerance, tolerance) if isinstance(tolerance, int) else tolerance
        frac_tol = options.get("eps_frac_tol", 0.02) * 65536
        base = self.dut_base()
        rx_cfg = self.case["registers"]["RX_CFG"]
        fine_cfg = self.case["registers"]["FINE_CFG"]
        for job, expect in self.expected_jobs():
            if expect == "timeout" and job.get("tag") is not None:
                self.check_no_sync(job, syncs)
            if expect == "timeout" and job.get("burst") is not None and \
                    self.without_estimate(job):
                self.check_false_alarm(job)
            if expect not in nm.SYNC_OUTCOMES or job.get("sync") is False:
                continue
            burst = self.burst_of(job)
            name = f"sync job {job['index']}"
            after = self.after_cycle(job)
            found = [s for s in syncs if s["tag"] == job["tag"] and s["cycle"] > after]
            nth = self.occurrence(job, nm.SYNC_OUTCOMES)
            if len(found) <= nth:
                self.result(name, False, f"no SYNC snapshot with tag {job['tag']}")
                continue
            status = found[nth]
            expected_timing = burst["timing_index"] - (base if job.get("after_reset") else 0)
            error = (status["timing_index"] - expected_timing + 2 ** 31) % 2 ** 32 - 2 ** 31
            self.result(f"{name} timing_index", low <= error <= high,
                        f"{status['timing_index']} vs {expected_timing} (error {error})")
            valid = 0 if expect == "training_lost" else 1
            self.result(f"{name} EPS_INT_VALID", status["eps_int_valid"] == valid,
                        f"{status['eps_int_valid']} vs {valid}")
            eps_int = self.decided_eps_int(job, burst)
            if valid:
                self.result(f"{name} eps_int", status["eps_int"] == eps_int,
                            f"{status['eps_int']} vs {eps_int} (truth {burst['eps_int']})")
            frac_error = (status["eps_frac"] - burst["eps_frac_reg"] + 32768) % 65536 - 32768
            self.result(f"{name} eps_frac", abs(frac_error) <= frac_tol,
                        f"{status['eps_frac']} vs {burst['eps_frac_reg']} (error {frac_error})")
            if valid:
                expected_start = nm.start_subcarrier(eps_int)
                own = nm.start_subcarrier(status["eps_int"])
                self.result(f"{name} START_SC", status["start_sc"] == expected_start and
                            status["start_sc"] == own,
                            f"{status['start_sc']} vs {expected_start} (of EPS_INT "
                            f"{status['eps_int']}: {own})")
            mask = job.get("burst_mask", rx_cfg["ANT_MASK"])
            for a in self.case.get("dead", []) + self.case.get("saturated", []):
                if "burst_mask" not in job:
                    mask &= ~(1 << a)
            self.result(f"{name} BURST_MASK", status["burst_mask"] == mask,
                        f"{status['burst_mask']:x} vs {mask:x}")
            self.result(f"{name} METRIC_PEAK", status["metric_peak"] >= fine_cfg["THRESH"],
                        f"{status['metric_peak']:#06x} vs threshold {fine_cfg['THRESH']:#06x}")
            self.check_applied(job, burst, status, valid, options)

    # -------------------------------------------------------------------------
    # Applied fraction
    # -------------------------------------------------------------------------
    def acq(self):
        return self.load("acq", lambda: rc.read_acq(self.outdir))

    def searched_detection(self, status):
        """The passing search result that a snapshot reports, the search request before it
        and the listen detection at that request's centre."""
        records = [r for r in self.acq() if r["cycle"] < status["cycle"]]
        results = [k for k, r in enumerate(records) if r["kind"] == "F" and r["pass"] and
                   r["timing_index"] == status["timing_index"] and
                   r["eps_frac"] == status["eps_frac"]]
        if not results:
            raise rc.RecordError(f"no passing search result at timing index "
                                 f"{status['timing_index']} before cycle {status['cycle']}")
        position = results[-1]
        requests = [k for k in range(position) if records[k]["kind"] == "S"]
        if not requests:
            raise rc.RecordError("search result without a search request")
        request = records[requests[-1]]
        peak = (request["centre"] + CENTRE_LAG) % 2 ** 32
        detections = [records[k] for k in range(requests[-1])
                      if records[k]["kind"] == "D" and records[k]["peak_index"] == peak]
        if not detections:
            raise rc.RecordError(f"no listen detection at peak {peak} before the search of "
                                 f"centre {request['centre']}")
        return detections[-1], request, records[position]

    def expected_listen_ant(self, job):
        """The job's listen_ant, or LISTEN_ANT moved by failover past every antenna that
        the case makes dead, saturated or stuck, in ANT_MASK order."""
        if "listen_ant" in job:
            return int(job["listen_ant"])
        rx_cfg = self.case["registers"]["RX_CFG"]
        antenna = int(rx_cfg["LISTEN_ANT"])
        faulty = set(self.case.get("dead", []) + self.case.get("saturated", []) +
                     [int(a) for a in self.case.get("stuck", {})])
        if not rx_cfg.get("FAILOVER"):
            return antenna
        for step in range(1, nm.NUM_ANT + 1):
            if antenna not in faulty:
                break
            candidate = (int(rx_cfg["LISTEN_ANT"]) + step) % nm.NUM_ANT
            if (rx_cfg["ANT_MASK"] >> candidate) & 1:
                antenna = candidate
        return antenna

    def check_applied(self, job, burst, status, valid, options):
        """SYNC_APPLIED against the bit-true rule on the searched detection's own
        correlation, and the reported total against the truth."""
        name = f"sync job {job['index']}"
        if "eps_applied" not in status:
            self.result(f"{name} applied fraction", False, "SYNC_APPLIED not recorded")
            return
        try:
            detection, request, response = self.searched_detection(status)
        except rc.RecordError as error:
            self.result(f"{name} applied fraction", False, str(error))
            return
        track = self.case["registers"]["TRACK_CFG"]
        listen_ant = self.expected_listen_ant(job)

        # Request and result against the detection and the status
        own = (request["gamma_re"], request["gamma_im"], request["cp_clip"]) == \
            (detection["gamma_re"], detection["gamma_im"], detection["cp_clip"])
        self.result(f"{name} searched correlation", own,
                    f"request ({request['gamma_re']}, {request['gamma_im']}, clip "
                    f"{request['cp_clip']}), detection at {detection['peak_index']} "
                    f"({detection['gamma_re']}, {detection['gamma_im']}, clip "
                    f"{detection['cp_clip']})")
        settings = (request["listen_ant"], request["cp_weight"], request["cp_limit"])
        wanted = (listen_ant, track["CP_WEIGHT"], track["CP_LIMIT"])
        self.result(f"{name} search settings", settings == wanted,
                    f"listen antenna, CP_WEIGHT, CP_LIMIT {settings}, expected {wanted}")
        published = (status["eps_applied"], status["cp_used"], status["applied_tag"])
        reported = (response["eps_applied"], response["cp_used"], status["tag"])
        self.result(f"{name} SYNC_APPLIED of the search", published == reported,
                    f"EPS_APPLIED, CP_USED, TAG {published}, search result and tag {reported}")

        if "peak_tol" in options:
            base = self.dut_base() if job.get("after_reset") else 0
            offset = (detection["peak_index"] - (burst["t0"] - base) + 2 ** 31) % 2 ** 32 - 2 ** 31
            self.result(f"{name} listen peak", abs(offset) <= options["peak_tol"],
                        f"peak {detection['peak_index']}, T0 {offset:+d} "
                        f"(tolerance {options['peak_tol']})")

        flag = job.get("cp_used", options.get("cp_used"))
        if flag is not None:
            self.result(f"{name} CP_USED as the case sets", status["cp_used"] == int(bool(flag)),
                        f"{status['cp_used']} vs {int(bool(flag))}")

        # Residuals in spacings and the reported total
        frac_error = ((status["eps_frac"] - burst["eps_frac_reg"] + 32768) % 65536 - 32768) \
            * EPS_UNIT
        applied_error = (status["eps_applied"] * EPS_UNIT - burst["eps_frac"] + 0.5) % 1.0 - 0.5
        print(f"INFO {name}: residual of EPS_FRAC {frac_error:+.4f}, of EPS_APPLIED "
              f"{applied_error:+.4f} spacings (truth {burst['eps']:+.4f})")
        if valid:
            self.check_total(name, burst, status, options)

        # Bit-true rule. The model's angle is in floating point, so where it offers the
        # outcomes of the angles within the CORDIC's tolerance the status may be any one.
        arguments = (status["eps_frac"], detection["gamma_re"], detection["gamma_im"],
                     detection["cp_clip"], listen_ant, status["burst_mask"],
                     track["CP_WEIGHT"], track["CP_LIMIT"])
        try:
            expected, use = bt.applied_fraction(*arguments)
        except AttributeError as error:
            self.result(f"{name} EPS_APPLIED", False, f"bit-true model: {error}")
            return
        outcomes = getattr(bt, "applied_fraction_outcomes", None)
        allowed = outcomes(*arguments) if outcomes else {(expected, use)}
        allowed = {(int(value), int(bool(flag))) for value, flag in allowed}
        seen = (status["eps_applied"], status["cp_used"])
        self.result(f"{name} EPS_APPLIED and CP_USED", seen in allowed,
                    f"{seen} vs {int(expected), int(bool(use))} (allowed {sorted(allowed)}) "
                    f"from EPS_FRAC {status['eps_frac']}, Gamma ({detection['gamma_re']}, "
                    f"{detection['gamma_im']}), clip {detection['cp_clip']}, listen antenna "
                    f"{listen_ant}, mask {status['burst_mask']:x}")

    def check_total(self, name, burst, status, options):
        """The reported total eps_int + EPS_APPLIED against the truth."""
        tolerance = float(options.get("eps_total_tol", EPS_TOTAL_TOL))
        total = status["eps_int"] + status["eps_applied"] * EPS_UNIT
        truth = burst["eps_int"] + burst["eps_frac"]
        error = (total - truth + nm.N / 2) % nm.N - nm.N / 2
        self.result(f"{name} total offset", abs(error) <= tolerance,
                    f"EPS_INT {status['eps_int']} + EPS_APPLIED {status['eps_applied']} = "
                    f"{total:+.4f}, truth {truth:+.4f} (error {error:+.4f}, tolerance "
                    f"{tolerance})")

    def check_false_alarm(self, job):
        """A burst without an estimate free of its samples is searched and ends as a
        false alarm: the window times out, CNT_FALSE_ALARM counts it, and no
        ALL_EXCLUDED is raised."""
        reads, _, irqs = self.apb()
        name = f"false alarm job {job['index']}"
        after = self.after_cycle(job)
        events = 0
        for record in irqs:
            if record["cycle"] > after:
                events |= record["status"]
        errors = 0
        for record in reads:
            if record["cycle"] <= after:
                continue
            if record["addr"] == rg.ADDRESS["IRQ_STATUS"]:
                events |= record["data"]
            if record["addr"] == rg.ADDRESS["ERR_STATUS"]:
                errors |= record["data"]
        self.result(f"{name} JOB_TIMEOUT", bool(events & 1 << rg.IRQ_BITS["JOB_TIMEOUT"]),
                    f"IRQ_STATUS union {events:#x}")
        counted = [r["data"] for r in reads if r["addr"] == rg.ADDRESS["CNT_FALSE_ALARM"] and
                   r["cycle"] > after]
        self.result(f"{name} CNT_FALSE_ALARM", bool(counted) and counted[-1] > 0,
                    f"{counted[-1] if counted else 'never read'}")
        self.result(f"{name} no ALL_EXCLUDED", not errors & 1 << rg.ERR_BITS["ALL_EXCLUDED"],
                    f"ERR_STATUS union {errors:#x}")

    def check_no_sync(self, job, syncs):
        """A job that times out publishes no status: snapshots of its tag belong to others."""
        after = self.after_cycle(job)
        found = [s for s in syncs if s["tag"] == job["tag"] and s["cycle"] > after]
        others = sum(1 for j, e in self.expected_jobs() if e in nm.SYNC_OUTCOMES and
                     j.get("tag") == job["tag"] and j.get("after_reset") == job.get("after_reset"))
        self.result(f"sync job {job['index']} none", len(found) <= others,
                    f"{len(found)} snapshots with tag {job['tag']}, {others} bursts own it")

    # -------------------------------------------------------------------------
    # Events and register reads
    # -------------------------------------------------------------------------
    def check_irq(self, options):
        reads, _, irqs = self.apb()
        seen = 0
        for record in irqs:
            seen |= record["status"]
        for record in reads:
            if record["addr"] == rg.ADDRESS["IRQ_STATUS"]:
                seen |= record["data"]
        for name in options.get("expect", []):
            bit = 1 << rg.IRQ_BITS[name]
            self.result(f"irq {name} seen", bool(seen & bit), f"IRQ_STATUS union {seen:#x}")
        for name in options.get("absent", []):
            bit = 1 << rg.IRQ_BITS[name]
            self.result(f"irq {name} absent", not seen & bit, f"IRQ_STATUS union {seen:#x}")

    def check_err(self, options):
        reads, _, _ = self.apb()
        seen = 0
        for record in reads:
            if record["addr"] == rg.ADDRESS["ERR_STATUS"]:
                seen |= record["data"]
        for name in options.get("expect", []):
            bit = 1 << rg.ERR_BITS[name]
            self.result(f"err {name} read", bool(seen & bit), f"ERR_STATUS union {seen:#x}")
        for name in options.get("absent", []):
            bit = 1 << rg.ERR_BITS[name]
            self.result(f"err {name} absent", not seen & bit, f"ERR_STATUS union {seen:#x}")

    def check_reads(self, options):
        reads, _, _ = self.apb()
        for register, entries in options.items():
            address = rg.ADDRESS[register]
            values = [r["data"] for r in reads if r["addr"] == address]
            for bounds in entries if isinstance(entries, list) else [entries]:
                self.check_read(register, values, bounds)

    def check_read(self, register, values, bounds):
        if not values:
            self.result(f"read {register}", False, "never read")
            return
        position = bounds.get("read", -1)
        if not -len(values) <= position < len(values):
            self.result(f"read {register}", False, f"read {position} of {len(values)} missing")
            return
        value = values[position]
        field = bounds.get("field")
        if field:
            value = rg.unpack(register, value)[field]
        ok = True
        if "eq" in bounds:
            ok &= value == bounds["eq"]
        if "min" in bounds:
            ok &= value >= bounds["min"]
        if "max" in bounds:
            ok &= value <= bounds["max"]
        self.result(f"read {register}{'.' + field if field else ''}", ok,
                    f"{value} against {bounds}")

    def check_snapshot(self, options):
        """SYNC_* reads after a lone SYNC_TIMING read belong to one burst."""
        reads, syncs, _ = self.apb()
        job = self.case["jobs"][options.get("job", 0)]
        burst = self.burst_of(job)
        timing = [r for r in reads if r["addr"] == rg.ADDRESS["SYNC_TIMING"]]
        freq = [r for r in reads if r["addr"] == rg.ADDRESS["SYNC_FREQ"]]
        if not timing or not freq:
            self.result("snapshot", False, "SYNC_TIMING or SYNC_FREQ never read alone")
            return
        fields = rg.decode_sync(timing[0]["data"], freq[0]["data"], 0, 0, 0)
        expected_timing = burst["timing_index"] - (self.dut_base() if job.get("after_reset") else 0)
        tolerance = options.get("timing_tol", 2)
        ok = (fields["tag"] == job["tag"] and fields["eps_int"] == burst["eps_int"] and
              abs(fields["timing_index"] - expected_timing) <= tolerance)
        self.result("snapshot fields of one burst", ok,
                    f"tag {fields['tag']} eps_int {fields['eps_int']} timing "
                    f"{fields['timing_index']}, burst tag {job['tag']} eps_int "
                    f"{burst['eps_int']} timing {expected_timing}")
        later = [s for s in syncs if s["cycle"] > freq[0]["cycle"]]
        other = self.case["jobs"][options.get("next_job", 1)]
        self.result("snapshot next status kept", bool(later) and later[0]["tag"] == other["tag"],
                    f"next SYNC tag {later[0]['tag'] if later else None}, expected {other['tag']}")

    def check_acq(self, options):
        """Statistics shards need one event and one snapshot per job."""
        _, syncs, irqs = self.apb()
        jobs = [j for j in self.case["jobs"] if j.get("burst") is not None]
        self.result("acq records", len(syncs) == len(jobs) and len(irqs) == len(jobs),
                    f"{len(syncs)} SYNC and {len(irqs)} IRQ records for {len(jobs)} jobs")
        matched = sum(1 for j, s in zip(jobs, syncs) if s["tag"] == j["tag"])
        self.result("acq bursts found", matched > 0, f"{matched} of {len(jobs)} with their tag")

    def check_outcomes(self, options):
        """Jobs that may lose their burst at a limit: the counters must agree with the
        outcome that the stream shows for every job."""
        reads, _, _ = self.apb()
        outcomes = self.expected_jobs()
        for job, expect in outcomes:
            if nm.expected_outcome(job) == "either":
                self.figure(f"job {job['index']}: "
                            f"{'received' if expect == 'burst' else 'not received'}")
        expected = {"CNT_JOB_DONE": sum(1 for _, e in outcomes if e in nm.LLR_OUTCOMES),
                    "CNT_TIMEOUT": sum(1 for _, e in outcomes if e == "timeout")}
        for register, count in expected.items():
            values = [r["data"] for r in reads if r["addr"] == rg.ADDRESS[register]]
            self.result(f"outcomes {register}", bool(values) and values[-1] == count,
                        f"{values[-1] if values else 'never read'}, {count} by the stream")

    def check_model_outcome(self, options):
        """Jobs that may lose their burst at a limit (every "either" job unless jobs
        lists them) must end as the float model with the rule's DC estimates ends
        them: received when its acquisition accepts a burst in the job's window and
        timed out otherwise."""
        listed = options.get("jobs")
        syncs = self.float_receptions()
        for job in self.case["jobs"]:
            if listed is None and nm.expected_outcome(job) != "either":
                continue
            if listed is not None and job["index"] not in listed:
                continue
            name = f"model_outcome job {job['index']}"
            tags = [j.get("tag") for j in self.case["jobs"]]
            if job.get("tag") is None or tags.count(job["tag"]) > 1:
                self.result(name, False, "the job's tag is not unique")
                continue
            opened = any(beat["job_first"] and beat["tag"] == job["tag"]
                         for beat in self.beats())
            seen = "burst" if opened else "timeout"
            sync = syncs[job["index"]]
            model = "timeout" if sync is None else "burst"
            detail = "no burst" if sync is None else \
                f"burst mask {sync['burst_mask']:x}, timing {sync['timing_index']}"
            self.result(name, seen == model,
                        f"stream {seen}, float model {model} ({detail})")

    # -------------------------------------------------------------------------
    # Received with the right offset, or rejected
    # -------------------------------------------------------------------------
    def check_received_or_rejected(self, options):
        """Every job with a burst, or every job of jobs, is judged by its event, the
        n-th IRQ record for the n-th job. A received job must have its SYNC snapshot,
        timing, EPS_INT_VALID, offset and packet. A rejected one must show ERROR at the
        event, ALL_EXCLUDED in the first ERR_STATUS read after it and no packet. With
        model, the float model with the rule's DC estimates must end the job the same
        way and, where it receives the burst, with the right offset."""
        reads, syncs, irqs = self.apb()
        low, high = options.get("timing_tol", [-40, 8])
        sync_bit = 1 << rg.IRQ_BITS["SYNC_DONE"]
        timeout_bit = 1 << rg.IRQ_BITS["JOB_TIMEOUT"]
        error_bit = 1 << rg.IRQ_BITS["ERROR"]
        excluded_bit = 1 << rg.ERR_BITS["ALL_EXCLUDED"]
        jobs = self.case["jobs"]
        if len(irqs) != len(jobs):
            self.result("received_or_rejected events", False,
                        f"{len(irqs)} IRQ records for {len(jobs)} jobs")
            return
        errors = [r for r in reads if r["addr"] == rg.ADDRESS["ERR_STATUS"]]
        tags = [j.get("tag") for j in jobs]
        listed = options.get("jobs")
        for k, job in enumerate(jobs):
            judged = job.get("burst") is not None if listed is None else k in listed
            if not judged:
                continue
            name = f"received_or_rejected job {k}"
            if job.get("tag") is None or tags.count(job["tag"]) > 1:
                self.result(name, False, "the job's tag is not unique")
                continue
            event = irqs[k]
            later = irqs[k + 1]["cycle"] if k + 1 < len(irqs) else float("inf")
            opened = any(beat["job_first"] and beat["tag"] == job["tag"]
                         for beat in self.beats())
            if event["status"] & sync_bit:
                self.check_received(name, job, event, syncs, opened, low, high)
                seen = "received"
            elif event["status"] & timeout_bit:
                read = [r["data"] for r in errors if event["cycle"] < r["cycle"] < later]
                faults = []
                if not event["status"] & error_bit:
                    faults.append("no ERROR at the time-out")
                if not read:
                    faults.append("ERR_STATUS not read after the time-out")
                elif not read[0] & excluded_bit:
                    faults.append(f"ERR_STATUS {read[0]:#x} without ALL_EXCLUDED")
                if opened:
                    faults.append("a packet with its tag")
                self.result(name, not faults,
                            f"rejected, IRQ_STATUS {event['status']:#x}, ERR_STATUS "
                            f"{f'{read[0]:#x}' if read else 'not read'}"
                            + (f" ({', '.join(faults)})" if faults else ""))
                seen = "rejected"
            else:
                self.result(name, False, f"IRQ_STATUS {event['status']:#x} at the job's "
                            f"event holds neither SYNC_DONE nor JOB_TIMEOUT")
                continue
            if options.get("model"):
                self.check_model_reception(name, job, seen)

    def check_received(self, name, job, event, syncs, opened, low, high):
        burst = self.burst_of(job)
        after = [s for s in syncs if s["cycle"] > event["cycle"]]
        if not after or after[0]["tag"] != job["tag"] or "eps_applied" not in after[0]:
            self.result(name, False, "received without its own SYNC snapshot")
            return
        status = after[0]
        total = status["eps_int"] + status["eps_applied"] * EPS_UNIT
        truth = burst["eps_int"] + burst["eps_frac"]
        timing = (status["timing_index"] - burst["timing_index"] + 2 ** 31) % 2 ** 32 - 2 ** 31
        faults = []
        if not status["eps_int_valid"]:
            faults.append("EPS_INT_VALID clear")
        elif not self.total_matches(status["eps_int"], status["eps_applied"] * EPS_UNIT, burst):
            faults.append("wrong offset")
        if not low <= timing <= high:
            faults.append(f"timing error outside [{low}, {high}]")
        if not opened:
            faults.append("no packet")
        self.result(name, not faults,
                    f"received, BURST_MASK {status['burst_mask']:x}, EPS_INT "
                    f"{status['eps_int']} (truth {burst['eps_int']}), total {total:+.4f} "
                    f"against {truth:+.4f}, timing error {timing:+d}"
                    + (f" ({', '.join(faults)})" if faults else ""))

    def check_model_reception(self, name, job, seen):
        sync = self.float_receptions()[job["index"]]
        model = "rejected" if sync is None else "received"
        detail = f"stream {seen}, float model {model}"
        ok = seen == model
        if sync is not None:
            burst = self.burst_of(job)
            y = rf.burst_samples(self.rf(), self.case, sync)
            eps_int, _, _ = rf.receive(y, sync, self.case["registers"], int(job["mcs"]), 0)
            right = self.total_matches(eps_int, sync["eps_applied"], burst)
            ok &= right
            detail += (f" on mask {sync['burst_mask']:x} with eps_int {eps_int} and total "
                       f"{eps_int + sync['eps_applied']:+.4f}"
                       + ("" if right else " (wrong offset)"))
        self.result(f"{name} model", ok, detail)

    # -------------------------------------------------------------------------
    # LLR stream framing
    # -------------------------------------------------------------------------
    def check_framing(self, options):
        llr_jobs = [(j, e) for j, e in self.expected_jobs() if e in nm.LLR_OUTCOMES]
        groups = self.packets()
        self.result("framing packet count", len(groups) == len(llr_jobs),
                    f"{len(groups)} packets, {len(llr_jobs)} expected")
        _, syncs, _ = self.apb()
        for position, (job, expect) in enumerate(llr_jobs):
            if position >= len(groups):
                break
            packet = groups[position]
            name = f"framing job {job['index']}"
            bits = self.bits_per_sc(job)
            beats_per_symbol = nm.BEATS_PER_SYMBOL[bits]
            last_keep = (1 << ((nm.NUM_DATA * bits) % 8 or 8)) - 1
            nsym = int(job["nsym"])
            truncated = expect == "truncated"
            faults = []
            total_llrs = sum(bin(b["tkeep"]).count("1") for b in packet)
            if not truncated and total_llrs != nsym * nm.NUM_DATA * bits:
                faults.append(f"{total_llrs} LLRs, {nsym * nm.NUM_DATA * bits} expected")
            if not truncated and len(packet) != nsym * beats_per_symbol:
                faults.append(f"{len(packet)} beats, {nsym * beats_per_symbol} expected")
            burst = self.burst_of(job)
            expected_start = None
            if burst and expect != "training_lost":
                expected_start = nm.start_subcarrier(self.decided_eps_int(job, burst))
            nth = self.occurrence(job, nm.SYNC_OUTCOMES)
            sync = [s for s in syncs if s["tag"] == job.get("tag")][nth:]
            for i, beat in enumerate(packet):
                where = f"beat {i}"
                within = i % beats_per_symbol
                if beat["tag"] != job.get("tag"):
                    faults.append(f"{where} tag {beat['tag']} vs {job.get('tag')}")
                if beat["job_first"] != (i == 0):
                    faults.append(f"{where} JOB_FIRST {beat['job_first']}")
                if beat["sym_first"] != (within == 0):
                    faults.append(f"{where} SYM_FIRST {beat['sym_first']}")
                keep = last_keep if within == beats_per_symbol - 1 else 0xFF
                if beat["tkeep"] != keep:
                    faults.append(f"{where} TKEEP {beat['tkeep']:#x} vs {keep:#x}")
                unused = beat["tdata"] & ~bt.lane_mask(beat["tkeep"])
                if unused:
                    faults.append(f"{where} unused lanes not zero")
                is_last = (not truncated) and i == nsym * beats_per_symbol - 1
                if beat["tlast"] != int(is_last):
                    faults.append(f"{where} TLAST {beat['tlast']}")
                if expected_start is not None and beat["start_sc"] != expected_start:
                    faults.append(f"{where} START_SC {beat['start_sc']} vs {expected_start}")
                if sync and beat["start_sc"] != sync[0]["start_sc"]:
                    faults.append(f"{where} START_SC {beat['start_sc']} differs from "
                                  f"SYNC_METRIC.START_SC {sync[0]['start_sc']}")
                if beat["lost"] and beat["tdata"] != 0:
                    faults.append(f"{where} lost beat carries non-zero LLRs")
                for value in bt.unpack_lanes(beat["tdata"], beat["tkeep"]):
                    if value < -31 or value > 31:
                        faults.append(f"{where} LLR {value} outside -31..31")
                        break
                if len(faults) > 12:
                    break
            symbols = self.symbols_of(packet, job)
            lost = [m for m, s in enumerate(symbols) if any(b["lost"] for b in s)]
            for m in lost:
                if not all(b["lost"] for b in symbols[m]):
                    faults.append(f"symbol {m + 1} has mixed LOST flags")
            if expect == "training_lost" and len(lost) != len(symbols):
                faults.append(f"training lost but only symbols {lost} flagged")
            if expect == "lost_some" and not lost:
                faults.append("no symbol flagged lost")
            if expect == "burst" and lost:
                faults.append(f"unexpected lost symbols {[m + 1 for m in lost]}")
            self.result(name, not faults, "; ".join(faults[:12]) or
                        f"{len(packet)} beats, {nsym} symbols, lost {[m + 1 for m in lost]}")

    # -------------------------------------------------------------------------
    # Hard decisions
    # -------------------------------------------------------------------------
    def packet_llrs(self, packet, job):
        """LLRs per symbol [m] as arrays of 825 x B in LLR order, with lost flags."""
        bits = self.bits_per_sc(job)
        out = []
        for symbol in self.symbols_of(packet, job):
            values = []
            for beat in symbol:
                values += bt.unpack_lanes(beat["tdata"], beat["tkeep"])
            lost = any(b["lost"] for b in symbol)
            if len(values) != nm.NUM_DATA * bits:
                out.append((None, lost))
            else:
                out.append((np.array(values).reshape(nm.NUM_DATA, bits), lost))
        return out

    def truth_bits(self, burst, bits):
        return [np.array([int(c) for c in s]).reshape(nm.NUM_DATA, bits) for s in burst["bits"]]

    def check_ber(self, options):
        for job, expect in self.expected_jobs():
            if expect not in ("burst", "lost_some", "lossy") or job.get("ber") is False:
                continue
            name = f"ber job {job['index']}"
            packet = self.packet_of(job)
            if packet is None:
                self.result(name, False, "no packet")
                continue
            burst = self.burst_of(job)
            bits = self.bits_per_sc(job)
            truth = self.truth_bits(burst, bits)
            order = nm.llr_order(self.decided_eps_int(job, burst))
            rows = [rf.DATA_INDEX[int(f)] for f in order]
            picked = job.get("ber_symbols")
            errors = 0
            counted = 0
            seen = set()
            for m, (llrs, lost) in enumerate(self.packet_llrs(packet, job)):
                if lost or m >= len(truth):
                    continue
                if picked is not None and m + 1 not in picked:
                    continue
                seen.add(m + 1)
                if llrs is None:
                    errors += nm.NUM_DATA * bits
                    counted += nm.NUM_DATA * bits
                    continue
                decided = (llrs <= 0).astype(int)
                errors += int(np.sum(decided != truth[m][rows]))
                counted += llrs.size
            if counted == 0:
                self.result(name, False, "no symbol to compare")
                continue
            missing = sorted(set(picked) - seen) if picked is not None else []
            if missing:
                self.result(name, False, f"data symbols {missing} lost or not delivered")
                continue
            ber = errors / counted
            scope = f" of data symbols {sorted(seen)}" if picked is not None else ""
            self.result(name, ber <= options.get("max", 0.0),
                        f"{errors} errors in {counted} bits{scope} (BER {ber:.2e}, bound "
                        f"{options.get('max', 0.0):.1e})")

    # -------------------------------------------------------------------------
    # Equalizer output, EVM and bit-true demapper
    # -------------------------------------------------------------------------
    def eq_symbols(self, job):
        """Equalizer records of a job by data symbol index (1..NSYM), in arrival order."""
        eq = self.eq()
        select = np.nonzero((eq["tag"] == job["tag"]) & (eq["cycle"] > self.after_cycle(job)))[0]

        # Runs of one burst: a new run starts where the symbol index falls back.
        runs = []
        previous = None
        for row in select:
            index = int(eq["index"][row])
            full = runs and len(runs[-1].get(index, [])) >= nm.NUM_DATA
            if previous is None or index < previous or full:
                runs.append({})
            runs[-1].setdefault(index, []).append(row)
            previous = index
        nth = self.occurrence(job, nm.LLR_OUTCOMES)
        if nth >= len(runs):
            return {}
        return {m: np.array(rows) for m, rows in runs[nth].items() if 1 <= m <= int(job["nsym"])}

    def check_eq_order(self, job, chunks, burst):
        eq = self.eq()
        order = nm.llr_order(self.decided_eps_int(job, burst))
        bad = 0
        for m, rows in chunks.items():
            if not np.array_equal(eq["freq"][rows], order):
                bad += 1
        self.result(f"eq order job {job['index']}", bad == 0 and len(chunks) == int(job["nsym"]),
                    f"{len(chunks)} symbols, {bad} out of order")

    def float_values(self, job):
        """Float values of a job, its samples less the DC estimate of the rule."""
        return self.float_receive(job)

    def symbol_error(self, rows, bits_of_symbol, bits):
        """Squared error and reference power of one equalized symbol against its PAM."""
        eq = self.eq()
        pam = nm.map_bits(bits_of_symbol, bits)
        order_rows = [rf.DATA_INDEX[int(f)] for f in eq["freq"][rows]]
        values = (eq["re"][rows] + 1j * eq["im"][rows]) / 256.0
        return (float(np.sum(np.abs(values - pam[order_rows]) ** 2)),
                float(np.sum(np.abs(pam[order_rows]) ** 2)))

    def check_evm(self, options):
        eq = self.eq()
        for job, expect in self.expected_jobs():
            if expect not in ("burst", "lost_some"):
                continue
            name = f"evm job {job['index']}"
            burst = self.burst_of(job)
            bits = self.bits_per_sc(job)
            chunks = self.eq_symbols(job)
            self.check_eq_order(job, chunks, burst)
            truth = self.truth_bits(burst, bits)
            error = 0.0
            reference = 0.0
            for m, rows in chunks.items():
                if np.any(eq["lost"][rows]) or rows.size != nm.NUM_DATA:
                    continue
                symbol_error, symbol_reference = self.symbol_error(rows, truth[m - 1], bits)
                error += symbol_error
                reference += symbol_reference
            if reference == 0:
                self.result(name, False, "no equalized symbol recorded")
                continue
            evm = 10 * np.log10(max(error, 1e-30) / reference)
            if "max_db" in options:
                self.result(name, evm <= options["max_db"],
                            f"{evm:.2f} dB, bound {options['max_db']} dB")
            if "min_db" in options:
                self.result(f"{name} floor", evm >= options["min_db"],
                            f"{evm:.2f} dB, at least {options['min_db']} dB")
            if "vs_float_db" in options:
                values = self.float_values(job)
                if values is None:
                    self.result(f"{name} vs float", False, "float model found no burst")
                    continue
                pam = np.array([nm.map_bits(t, bits) for t in truth])
                evm_float = rf.evm_db(values, pam)
                self.result(f"{name} vs float", evm <= evm_float + options["vs_float_db"],
                            f"RTL {evm:.2f} dB, float {evm_float:.2f} dB, "
                            f"allowed {options['vs_float_db']} dB worse")
            if options.get("known_dc"):
                self.report_known_dc(job)

    # -------------------------------------------------------------------------
    # EVM next to the receiver's DC bin
    # -------------------------------------------------------------------------
    def float_clips(self, rec):
        """Clip flags for the float model. With float_clips = final_gain a clip counts
        only when the gain 1,023 samples later is the same, so clips taken before a
        gain step inside a training symbol do not exclude an antenna. The rule is the
        fine search's alone: the listen detector takes every raw clip."""
        clip = rf.antenna_clips(rec)
        rule = self.case.get("float_clips", "all")
        if rule == "all":
            return clip
        if rule != "final_gain":
            raise ValueError(f"unknown float_clips rule {rule}")
        gain = rec["gain"]
        later = gain[np.minimum(np.arange(gain.size) + nm.N - 1, gain.size - 1)]
        return clip & (gain == later)[None, :]

    def float_jobs(self):
        """Jobs with the window starts of the jobs after a reset moved to the block's count."""
        shifted = any(j.get("after_reset") for j in self.case["jobs"])
        dut = self.dut_base() if shifted else 0
        jobs = [dict(j, window_start=j["window_start"] + (dut if j.get("after_reset") else 0))
                for j in self.case["jobs"]]
        return jobs, dut

    def float_receptions(self, known_dc=False):
        """Float acquisition of every job on the recorded samples. The float receiver
        removes the DC estimates of the interface specification (section 7), or with
        known_dc the DC of the case."""
        def loader():
            rec = self.rf()
            base = int(rec["sample"][0])
            jobs, dut = self.float_jobs()
            clip = self.float_clips(rec)
            if known_dc:
                y = rf.to_float(rec, self.case)
                return rf.acquire_jobs(y, clip, jobs, self.case["registers"], base,
                                       rf.raw_energy(rec), rec["gain"],
                                       listen_clip=rf.antenna_clips(rec))
            outcomes = []
            syncs = rf.acquire_rule(rec, clip, jobs, self.case, base, dut, outcomes)
            self.cache["float_outcomes"] = outcomes
            return syncs
        return self.load(("float_receptions", known_dc), loader)

    def float_outcomes(self):
        """End of every detection of the float acquisition with the rule's estimates,
        positions in the record."""
        self.float_receptions()
        return self.cache["float_outcomes"]

    def rf_base(self):
        return int(self.rf()["sample"][0])

    def float_receive(self, job, known_dc=False):
        """Float values of a job, computed once per job and DC removal."""
        def loader():
            sync = self.float_receptions(known_dc)[job["index"]]
            if sync is None:
                return None
            y = rf.burst_samples(self.rf(), self.case, sync)
            _, values, _ = rf.receive(y, sync, self.case["registers"], int(job["mcs"]),
                                      int(job["nsym"]))
            return values
        return self.load(("float", job["index"], known_dc), loader)

    def near_dc(self, freqs, eps_int, half_width):
        bins = np.mod(np.asarray(freqs) + eps_int, nm.N)
        return np.minimum(bins, nm.N - bins) <= half_width

    def whole_symbols(self, job, truth, bits, half_width):
        """The job's recorded symbols that hold every data subcarrier, each as its
        number, the mask of subcarriers within half_width bins of DC, the equalized
        values and the ideal points, in the order of the record."""
        eq = self.eq()
        burst = self.burst_of(job)
        for m, rows in sorted(self.eq_symbols(job).items()):
            if np.any(eq["lost"][rows]) or rows.size != nm.NUM_DATA:
                continue
            freqs = eq["freq"][rows]
            near = self.near_dc(freqs, burst["eps_int"], half_width)
            order_rows = [rf.DATA_INDEX[int(f)] for f in freqs]
            pam = nm.map_bits(truth[m - 1], bits)[order_rows]
            values = (eq["re"][rows] + 1j * eq["im"][rows]) / 256.0
            yield m, near, values, pam

    def check_evm_dc(self, options):
        """EVM of the data subcarriers whose FFT bin lies within half_width bins of
        bin 0, against the float model on the same symbols. The float model with the
        known DC is reported beside it and not judged."""
        half_width = int(options.get("half_width", 8))
        allowed = float(options["vs_float_db"])
        for job, expect in self.expected_jobs():
            if expect not in ("burst", "lost_some"):
                continue
            name = f"evm_dc job {job['index']}"
            burst = self.burst_of(job)
            bits = self.bits_per_sc(job)
            truth = self.truth_bits(burst, bits)
            error = 0.0
            reference = 0.0
            counted = 0
            symbols = []
            for m, pick, values, pam in self.whole_symbols(job, truth, bits, half_width):
                error += float(np.sum(np.abs(values[pick] - pam[pick]) ** 2))
                reference += float(np.sum(np.abs(pam[pick]) ** 2))
                counted += int(np.sum(pick))
                symbols.append(m)
            if reference == 0:
                self.result(name, False, "no equalized subcarrier next to DC recorded")
                continue
            evm = 10 * np.log10(max(error, 1e-30) / reference)
            values = self.float_receive(job)
            if values is None:
                self.result(name, False, f"RTL {evm:.2f} dB, float model found no burst")
                continue
            near = self.near_dc(nm.DATA_FREQS, burst["eps_int"], half_width)
            rows = np.array(symbols) - 1
            pam = np.array([nm.map_bits(truth[m], bits) for m in rows])
            evm_float = rf.evm_db(values[rows][:, near], pam[:, near])
            self.result(name, evm <= evm_float + allowed,
                        f"RTL {evm:.2f} dB, float {evm_float:.2f} dB over {counted} values "
                        f"within {half_width} bins of DC, allowed {allowed} dB worse")

            self.report_known_dc(job, half_width)

    def check_dc_band(self, options):
        """The design's EVM on the data subcarriers within half_width bins of DC
        against its EVM on the other data subcarriers of the same symbols. No model
        takes part, and the bound max_gap_db is fixed."""
        half_width = int(options.get("half_width", 8))
        gap_max = float(options.get("max_gap_db", 10.0))
        for job, expect in self.expected_jobs():
            if expect not in ("burst", "lost_some"):
                continue
            name = f"dc_band job {job['index']}"
            bits = self.bits_per_sc(job)
            truth = self.truth_bits(self.burst_of(job), bits)
            sums = np.zeros((2, 2))
            for _, near, values, pam in self.whole_symbols(job, truth, bits, half_width):
                for region, pick in enumerate((near, ~near)):
                    sums[region, 0] += float(np.sum(np.abs(values[pick] - pam[pick]) ** 2))
                    sums[region, 1] += float(np.sum(np.abs(pam[pick]) ** 2))
            if np.any(sums[:, 1] == 0):
                self.result(name, False, "no equalized subcarrier recorded on one side")
                continue
            evm = 10 * np.log10(np.maximum(sums[:, 0], 1e-30) / sums[:, 1])
            gap = evm[0] - evm[1]
            self.result(name, gap <= gap_max,
                        f"RTL {evm[0]:.2f} dB within {half_width} bins of DC, {evm[1]:.2f} dB "
                        f"on the other data subcarriers, {gap:+.2f} dB apart, at most "
                        f"{gap_max} dB allowed")

    def report_known_dc(self, job, half_width=8):
        """Prints, without judging it, the EVM of the float model with the known DC of
        the case beside the RTL and the float model of the DC rule, near DC and over the
        burst. The difference of the two float figures is the DC rule's own loss."""
        eq = self.eq()
        name = f"known DC job {job['index']}"
        burst = self.burst_of(job)
        bits = self.bits_per_sc(job)
        truth = self.truth_bits(burst, bits)
        rule = self.float_receive(job)
        known = self.float_receive(job, known_dc=True)
        if rule is None or known is None:
            print(f"INFO {name}: not measured, a float model found no burst")
            return
        near = self.near_dc(nm.DATA_FREQS, burst["eps_int"], half_width)
        sums = np.zeros((3, 2, 2))
        for m, rows in sorted(self.eq_symbols(job).items()):
            if np.any(eq["lost"][rows]) or rows.size != nm.NUM_DATA:
                continue
            order_rows = [rf.DATA_INDEX[int(f)] for f in eq["freq"][rows]]
            pam = nm.map_bits(truth[m - 1], bits)
            rtl = np.zeros(nm.NUM_DATA, dtype=complex)
            rtl[order_rows] = (eq["re"][rows] + 1j * eq["im"][rows]) / 256.0
            for side, values in enumerate((rtl, rule[m - 1], known[m - 1])):
                for region, pick in enumerate((near, np.ones_like(near))):
                    sums[side, region, 0] += np.sum(np.abs(values[pick] - pam[pick]) ** 2)
                    sums[side, region, 1] += np.sum(np.abs(pam[pick]) ** 2)
        if sums[0, 1, 1] == 0:
            print(f"INFO {name}: not measured, no equalized symbol recorded")
            return
        evm = 10 * np.log10(np.maximum(sums[:, :, 0], 1e-30) / sums[:, :, 1])
        print(f"INFO {name}: within {half_width} bins of DC RTL {evm[0, 0]:.2f} dB, "
              f"float {evm[1, 0]:.2f} dB, float with the known DC {evm[2, 0]:.2f} dB, "
              f"rule loss {evm[1, 0] - evm[2, 0]:+.2f} dB; whole burst RTL {evm[0, 1]:.2f} dB, "
              f"float {evm[1, 1]:.2f} dB, float with the known DC {evm[2, 1]:.2f} dB, "
              f"rule loss {evm[1, 1] - evm[2, 1]:+.2f} dB")

    def check_restart_dc(self, options):
        """A search restarted on a stronger peak keeps the DC estimate chosen for the
        first peak's T0. The float model must see the restart, and its EVM next to DC
        with the estimate that the burst's own T0 would choose must be at least
        min_gap_db worse, so that the evm_dc check tells the two rules apart."""
        half_width = int(options.get("half_width", 8))
        gap = float(options.get("min_gap_db", 3.0))
        for index in options.get("jobs", [0]):
            job = self.case["jobs"][index]
            name = f"restart DC job {job['index']}"
            sync = self.float_receptions()[job["index"]]
            front = sync.get("front") if sync is not None else None
            if front is None or "restart_of" not in front:
                self.result(name, False, "the float model saw no restarted search")
                continue
            burst = self.burst_of(job)
            bits = self.bits_per_sc(job)
            truth = self.truth_bits(burst, bits)
            y = rf.dcf.burst_samples(self.rf(), front["own"])
            _, own, _ = rf.receive(y, sync, self.case["registers"], int(job["mcs"]),
                                   int(job["nsym"]))
            rule = self.float_receive(job)
            if own is None or rule is None:
                self.result(name, False, "float values missing")
                continue
            near = self.near_dc(nm.DATA_FREQS, burst["eps_int"], half_width)
            pam = np.array([nm.map_bits(truth[m], bits) for m in range(int(job["nsym"]))])
            evm_rule = rf.evm_db(rule[:, near], pam[:, near])
            evm_own = rf.evm_db(own[:, near], pam[:, near])
            first = front["restart_of"]
            self.result(name, evm_own - evm_rule >= gap,
                        f"float within {half_width} bins of DC {evm_rule:.2f} dB with the "
                        f"first T0's estimate (rank {first['rank']}), {evm_own:.2f} dB with "
                        f"the burst's own (rank {front['own']['rank']}), at least {gap} dB "
                        f"apart")

    def training_energy(self, front, timing, offsets, late=0):
        """R of every antenna over the fine engine's 383 samples after timing, with the
        model's estimate of each gain period less one error per antenna (raw LSB at
        the final gain), corrected and brought to the final gain as the conditioning
        does (interface specification, section 7.2). late moves every period boundary
        that many samples after its step index."""
        rec = self.rf()
        position = timing + 1 - int(rec["sample"][0])
        span = slice(position, position + 383)
        if position < 0 or position + 383 > rec["raw"].shape[1]:
            raise rc.RecordError(f"training samples after {timing} not recorded")
        index = rec["sample"][span]
        period = bt.sample_period(index, [(i + late, db) for i, db in front["log"]])
        totals = np.array(bt.period_gains(front["log"]))
        scaled = bool(self.case["registers"]["AGC_CFG"].get("DC_SCALED", 0))
        energy = np.zeros(nm.NUM_ANT)
        for a in range(nm.NUM_ANT):
            estimates = np.array([complex(p[a]) for p in front["periods"]])
            shift = 10.0 ** (-totals / 20.0) if scaled else np.ones(totals.size)
            d = 16.0 * (rec["raw"][a, span] - (estimates + offsets[a] * shift)[period])
            corr = self.case["registers"][f"IQ_CORR{a}"]
            im = (corr["GAIN"] * d.imag + rg.signed(corr["PHASE"], 16) * d.real) / 2.0 ** 14
            y = (d.real + 1j * im) * 10.0 ** (totals[period] / 20.0)
            y = np.clip(y.real, -32768, 32767) + 1j * np.clip(y.imag, -32768, 32767)
            energy[a] = float(np.sum(np.abs(y) ** 2))
        return energy

    def check_dc_power(self, options):
        """SYNC_POWERx against the training energy that the model's DC estimate leaves,
        on the design's own timing, for the jobs listed (every job by default). The
        bound is the largest change that a DC error of dc_tol LSB at the final gain, in
        any direction, makes to the energy, plus one count. The DC error that fits the
        reported power is printed.

        The sample at a step index may be taken at either gain. The design's fine
        engine scales it as a sample of the period before the step, where section 7.2
        puts it in the period after, and one sample moves the energy by more than the
        bound, which is meant for the DC alone."""
        _, syncs, _ = self.apb()
        tolerance = float(options.get("dc_tol", 2.0))
        listed = options.get("jobs")
        directions = np.exp(2j * np.pi * np.arange(32) / 32)
        base = self.dut_base()
        for job, expect in self.expected_jobs():
            if expect not in nm.SYNC_OUTCOMES or job.get("sync") is False:
                continue
            if listed is not None and job["index"] not in listed:
                continue
            name = f"dc_power job {job['index']}"
            after = self.after_cycle(job)
            found = [s for s in syncs if s["tag"] == job["tag"] and s["cycle"] > after]
            nth = self.occurrence(job, nm.SYNC_OUTCOMES)
            sync = self.float_receptions()[job["index"]]
            if len(found) <= nth or sync is None:
                self.result(name, False, "no status" if len(found) <= nth else
                            "float model found no burst")
                continue
            status = found[nth]
            front = sync["front"]
            timing = status["timing_index"] + (base if job.get("after_reset") else 0)
            zero = np.zeros(nm.NUM_ANT, dtype=complex)
            model = self.training_energy(front, timing, zero)
            boundary = self.training_energy(front, timing, zero, late=1)
            for a in range(nm.NUM_ANT):
                if not (status["burst_mask"] >> a) & 1:
                    continue
                reported = status["power"][a]
                expected = min(int(model[a]) >> 20, 0xFFFF)
                other = min(int(boundary[a]) >> 20, 0xFFFF)

                # Energy against the error's size along every direction
                curves = []
                for u in directions:
                    offsets = zero.copy()
                    points = []
                    for size in (1.0, 2.0):
                        offsets[a] = size * u
                        points.append(self.training_energy(front, timing, offsets)[a])
                    b = (points[1] - 2 * points[0] + model[a]) / 2.0
                    curves.append((points[0] - model[a] - b, b))
                bound = max(abs(s * tolerance + b * tolerance ** 2) for s, b in curves)
                allowed = bound / 2.0 ** 20 + 1.0
                fits = []
                for s, b in curves:
                    target = reported * 2.0 ** 20 + 2.0 ** 19 - model[a]
                    roots = np.roots([b, s, -target]) if b else [target / s]
                    fits += [float(r.real) for r in np.atleast_1d(roots)
                             if abs(r.imag) < 1e-9 and r.real >= 0]
                fit = f"{min(fits):.1f}" if fits else "no real"
                near = min(abs(reported - expected), abs(reported - other))
                either = f" ({other} with the step samples at the old gain)" \
                    if other != expected else ""
                self.result(f"{name} antenna {a}", near <= allowed,
                            f"POWER{a} {reported}, {expected} with the model's estimate "
                            f"(rule {front['rank']}){either}, allowed {allowed:.1f} for "
                            f"{tolerance} LSB of DC, fits a DC {fit} LSB off the model's")

    def case_dc_periods(self, front, timing):
        """The case's own DC in raw LSB for every gain period of front's log, at the
        gain word of the period's first sample among the 383 after timing."""
        rec = self.rf()
        position = timing + 1 - int(rec["sample"][0])
        period = bt.sample_period(rec["sample"][position:position + 383], front["log"])
        dc = np.array([complex(re, im) for re, im in self.case["dc"]])
        periods = []
        for k in range(len(front["log"]) + 1):
            held = np.nonzero(period == k)[0]
            word = int(rec["gain"][position + held[0]]) if held.size else 64
            scaled = self.case.get("dc_scales_with_gain", False)
            periods.append(dc * (10.0 ** ((word - 64) / 20.0) if scaled else 1.0))
        return periods

    def check_dc_true(self, options):
        """SYNC_POWERx against the training energy that the case's own DC leaves, for
        the jobs listed. The model gives only the gain log, so the bound of dc_tol LSB
        at the final gain holds against the true DC whatever estimate the model picks.
        Bound and fit are formed as in dc_power."""
        _, syncs, _ = self.apb()
        tolerance = float(options.get("dc_tol", 4.0))
        directions = np.exp(2j * np.pi * np.arange(32) / 32)
        base = self.dut_base()
        for index in options.get("jobs", []):
            job = self.case["jobs"][index]
            name = f"dc_true job {index}"
            after = self.after_cycle(job)
            found = [s for s in syncs if s["tag"] == job["tag"] and s["cycle"] > after]
            nth = self.occurrence(job, nm.SYNC_OUTCOMES)
            sync = self.float_receptions()[index]
            if len(found) <= nth or sync is None:
                self.result(name, False, "no status" if len(found) <= nth else
                            "float model found no burst, so no gain log")
                continue
            status = found[nth]
            timing = status["timing_index"] + (base if job.get("after_reset") else 0)
            front = dict(sync["front"])
            front["periods"] = self.case_dc_periods(front, timing)
            zero = np.zeros(nm.NUM_ANT, dtype=complex)
            truth = self.training_energy(front, timing, zero)
            boundary = self.training_energy(front, timing, zero, late=1)
            for a in range(nm.NUM_ANT):
                if not (status["burst_mask"] >> a) & 1:
                    continue
                reported = status["power"][a]
                expected = min(int(truth[a]) >> 20, 0xFFFF)
                other = min(int(boundary[a]) >> 20, 0xFFFF)

                # Energy as a quadratic in the error's size along each direction
                bound = 0.0
                fits = []
                target = reported * 2.0 ** 20 + 2.0 ** 19 - truth[a]
                for u in directions:
                    offsets = zero.copy()
                    points = []
                    for size in (1.0, 2.0):
                        offsets[a] = size * u
                        points.append(self.training_energy(front, timing, offsets)[a])
                    b = (points[1] - 2 * points[0] + truth[a]) / 2.0
                    s = points[0] - truth[a] - b
                    bound = max(bound, abs(s * tolerance + b * tolerance ** 2))
                    roots = np.roots([b, s, -target]) if b else [target / s]
                    fits += [float(r.real) for r in np.atleast_1d(roots)
                             if abs(r.imag) < 1e-9 and r.real >= 0]
                allowed = bound / 2.0 ** 20 + 1.0
                near = min(abs(reported - expected), abs(reported - other))
                fit = f"{min(fits):.1f}" if fits else "no real"
                self.result(f"{name} antenna {a}", near <= allowed,
                            f"POWER{a} {reported}, {expected} with the case's DC removed, "
                            f"allowed {allowed:.1f} for {tolerance} LSB of DC, fits a DC "
                            f"{fit} LSB off the case's")

    def check_log_wait(self, options):
        """With DC_SCALED set, a search request waits W cycles after its detection, K + 3
        for a gain log of K steps and a scaled estimate, K + 2 for one taken as it is,
        with 2 and 0 for an empty log, and a request restarted on a stronger peak does
        not wait again (interface specification, sections 3.3, 3.4 and 7.6). The first
        request's delay after its detection must exceed the restarted one's by exactly
        the first request's wait, and the restarted log must hold a step, so that a
        second wait would show. The model's choice of the first estimate tells whether
        it is scaled."""
        _, syncs, _ = self.apb()
        records = rc.read_acq(self.outdir)
        for index in options.get("jobs", [0]):
            job = self.case["jobs"][index]
            name = f"log wait job {job['index']}"
            status = [s for s in syncs if s["tag"] == job.get("tag")]
            if not status:
                self.result(name, False, "no status with the job's tag")
                continue
            passed = [i for i, r in enumerate(records) if r["kind"] == "F" and r["pass"]
                      and r["timing_index"] == status[0]["timing_index"]]
            requests = [i for i in range(passed[0]) if records[i]["kind"] == "S"] \
                if passed else []
            if len(requests) < 2 or any(records[i]["kind"] == "F"
                                        for i in range(requests[-2], requests[-1])):
                self.result(name, False, "no restarted request before the passing result")
                continue

            # Each request against the detection of its own peak
            delays = []
            for i in requests[-2:]:
                peak = (records[i]["centre"] + nm.N - 1) % (1 << 32)
                found = [r for r in records[:i] if r["kind"] == "D" and r["peak_index"] == peak]
                if not found:
                    break
                cycle = records[i]["cycle"]
                delays.append((peak, cycle, cycle - found[-1]["cycle"]))
            if len(delays) < 2:
                self.result(name, False, "a request without its detection")
                continue

            # Gain logs of both peaks from the steps at the antenna before each request
            logs = [bt.burst_gain_log(self.antenna_steps(cycle), peak)[0]
                    for peak, cycle, _ in delays]
            sync = self.float_receptions()[job["index"]]
            front = sync["front"] if sync is not None else None
            first = front.get("restart_of", front) if front is not None else None
            if first is None:
                self.result(name, False, "the float model found no burst")
                continue
            scaled = first["kept"]
            wait = len(logs[0]) + (3 if scaled else 2) if logs[0] else (2 if scaled else 0)
            if not self.case["registers"]["AGC_CFG"].get("DC_SCALED", 0):
                wait = 0
            seen = delays[0][2] - delays[1][2]
            self.result(name, seen == wait and len(logs[1]) > 0,
                        f"first request {delays[0][2]} cycles after its detection (log of "
                        f"{len(logs[0])}, estimate rule {first['rank']}, "
                        f"{'kept' if scaled else 'current'}), restarted "
                        f"{delays[1][2]} (log of {len(logs[1])}), difference {seen}, "
                        f"expected {wait}")

    # -------------------------------------------------------------------------
    # EVM loss against the float model, job by job
    # -------------------------------------------------------------------------
    def burst_snr(self, burst):
        if burst.get("snr_db") is not None:
            return float(burst["snr_db"])
        if "snr_db" in self.case:
            return float(self.case["snr_db"])
        if "noise_dbfs" in self.case:
            return float(self.case.get("level_dbfs", -15.0)) + \
                float(burst.get("level_db", 0.0)) - float(self.case["noise_dbfs"])
        return None

    def burst_fault(self, burst):
        if "fault" in burst:
            return burst["fault"]
        faults = [f"dead {a}" for a in self.case.get("dead", [])]
        faults += [f"saturated {a}" for a in self.case.get("saturated", [])]
        faults += [f"stuck {a}" for a in self.case.get("stuck", {})]
        faults += ["tone"] if self.case.get("tones") else []
        return ", ".join(faults) if faults else "none"

    def evm_kind(self, mcs, snr, fault, lost, options):
        # Lost symbols are left out on both sides, but the RTL loop holds its
        # state across them and the float loop does not.
        if lost:
            return "lost"
        if fault != "none":
            return "fault"
        if mcs in options.get("target_mcs", [3]) and snr is not None and \
                snr >= options.get("target_snr_db", 30.0):
            return "target"
        return "other"

    def check_evm_float(self, options):
        report = os.path.join(self.outdir, "evm_float.json")
        if os.path.exists(report):
            os.remove(report)
        eq = self.eq()
        rec = self.rf()
        syncs = self.float_receptions()
        bound = float(options.get("bound_db", 0.3))
        guard = float(options.get("guard_db", 1.0))
        rows_out = []
        for job, expect in self.expected_jobs():
            if expect not in ("burst", "lost_some", "lossy"):
                continue
            name = f"evm float job {job['index']}"
            burst = self.burst_of(job)
            mcs = int(job["mcs"])
            bits = self.bits_per_sc(job)
            truth = self.truth_bits(burst, bits)
            snr = self.burst_snr(burst)
            fault = self.burst_fault(burst)
            sync = syncs[job["index"]]
            entry = {"job": job["index"], "burst": burst["index"], "mcs": mcs,
                     "nsym": int(job["nsym"]), "snr_db": snr, "fault": fault,
                     "level_db": burst.get("level_db", 0.0), "eps": burst["eps"],
                     "eps_int": burst["eps_int"], "eps_frac": burst["eps_frac"],
                     "timing_index": burst["timing_index"],
                     "t0_in_window": burst["t0"] - job["window_start"],
                     "window_len": job["window_len"], "burst_mask": job.get("burst_mask", 15),
                     "float_mask": None if sync is None else sync["burst_mask"],
                     "ppm": self.case.get("ppm", 0.0), "max_delay": burst.get("max_delay", 0)}

            # RTL values of the symbols not lost
            chunks = self.eq_symbols(job)
            kept = []
            rtl_error = 0.0
            reference = 0.0
            lost = False
            for m, rows in sorted(chunks.items()):
                if np.any(eq["lost"][rows]):
                    lost = True
                    continue
                if rows.size != nm.NUM_DATA or m > len(truth):
                    continue
                pam = nm.map_bits(truth[m - 1], bits)
                order_rows = [rf.DATA_INDEX[int(f)] for f in eq["freq"][rows]]
                values = (eq["re"][rows] + 1j * eq["im"][rows]) / 256.0
                rtl_error += float(np.sum(np.abs(values - pam[order_rows]) ** 2))
                reference += float(np.sum(np.abs(pam[order_rows]) ** 2))
                kept.append(m)
            lost = lost or len(chunks) < int(job["nsym"])
            kind = self.evm_kind(mcs, snr, fault, lost, options)
            limit = bound if kind == "target" and options.get("bound_fails", True) else guard
            entry.update({"kind": kind, "lost": lost, "symbols": len(kept),
                          "bound_db": bound, "fail_db": limit})

            # Float values of the same symbols on the same samples
            reason = None
            if not kept:
                reason = "no equalized symbol recorded"
            elif sync is None:
                reason = "float model found no burst"
            else:
                y = rf.burst_samples(rec, self.case, sync)
                eps_int, float_values, _ = rf.receive(y, sync, self.case["registers"], mcs,
                                                      int(job["nsym"]))
                entry["float_eps_int"] = eps_int
                entry["float_eps_applied"] = sync["eps_applied"]
                if float_values is None:
                    reason = "float model ran out of samples"
                elif not self.total_matches(eps_int, sync["eps_applied"], burst):
                    reason = (f"float model took eps_int {eps_int} + eps_applied "
                              f"{sync['eps_applied']:+.4f}")
            if reason is not None:
                entry.update({"verdict": "not judged", "reason": reason})
                rows_out.append(entry)
                self.result(name, kind != "target", f"{kind}, not judged: {reason}")
                continue
            float_error = 0.0
            for m in kept:
                pam = nm.map_bits(truth[m - 1], bits)
                float_error += float(np.sum(np.abs(float_values[m - 1] - pam) ** 2))
            rtl_db = 10 * np.log10(max(rtl_error, 1e-30) / reference)
            float_db = 10 * np.log10(max(float_error, 1e-30) / reference)
            loss = rtl_db - float_db
            verdict = "fail" if loss > limit else ("over" if loss > bound else "pass")
            entry.update({"rtl_db": round(rtl_db, 3), "float_db": round(float_db, 3),
                          "loss_db": round(loss, 3), "verdict": verdict})
            rows_out.append(entry)
            snr_text = "SNR unknown" if snr is None else f"{snr:.1f} dB"
            note = ", over the bound, reported only" if verdict == "over" else ""
            self.result(name, verdict != "fail",
                        f"{kind}, MCS {mcs}, {snr_text}, fault {fault}, {len(kept)} symbols, "
                        f"RTL {rtl_db:.2f} dB, float {float_db:.2f} dB, loss {loss:+.2f} dB, "
                        f"bound {bound:.2f} dB, fails above {limit:.2f} dB{note}")
        with open(report, "w") as handle:
            json.dump(rows_out, handle, indent=1)
        if not rows_out:
            self.result("evm float", False, "no job to judge")

    def check_demap(self, options):
        eq = self.eq()
        scale = self.case["registers"]["RX_TUNE"]["LLR_SCALE"]
        for job, expect in self.expected_jobs():
            if expect not in ("burst", "lost_some", "lossy", "training_lost"):
                continue
            name = f"demap job {job['index']}"
            packet = self.packet_of(job)
            if packet is None:
                self.result(name, False, "no packet")
                continue
            bits = self.bits_per_sc(job)
            chunks = self.eq_symbols(job)
            symbols = self.packet_llrs(packet, job)
            mismatches = 0
            compared = 0
            for m, rows in chunks.items():
                if m > len(symbols) or symbols[m - 1][0] is None or rows.size != nm.NUM_DATA:
                    mismatches += 1
                    continue
                seen, lost = symbols[m - 1]
                eq_lost = bool(np.any(eq["lost"][rows]))
                if eq_lost or lost:
                    mismatches += int(np.any(seen != 0)) + int(eq_lost != lost)
                    continue
                expected = bt.demap(eq["re"][rows], eq["im"][rows], eq["weight"][rows], bits,
                                    scale)
                mismatches += int(np.sum(seen != expected))
                compared += seen.size
            # A job without its training symbol has no LLR to compare, only zeros.
            enough = compared > 0 or expect == "training_lost"
            self.result(name, mismatches == 0 and len(chunks) == len(symbols) and enough,
                        f"{compared} LLRs, {mismatches} mismatches, {len(chunks)} eq symbols, "
                        f"{len(symbols)} LLR symbols")

    # -------------------------------------------------------------------------
    # Latency
    # -------------------------------------------------------------------------
    def check_latency(self, options):
        rec = self.rf()
        for job, expect in self.expected_jobs():
            if expect != "burst" or job.get("latency") is False:
                continue
            bound = job.get("latency_max", options.get("max", nm.LATENCY_LIMIT))
            name = f"latency job {job['index']}"
            burst = self.burst_of(job)
            packet = self.packet_of(job)
            hit = np.nonzero(rec["sample"] == burst["t0"])[0]
            if packet is None or hit.size == 0:
                self.result(name, False, "no packet or T0 strobe not recorded")
                continue
            latency = packet[0]["cycle"] - int(rec["cycle"][hit[0]])
            self.result(name, latency <= bound, f"{latency} cycles, bound {bound}")

    # -------------------------------------------------------------------------
    # Loop frequency in the NCO
    # -------------------------------------------------------------------------
    def nco_runs(self, job):
        """NCO windows of a job's bursts, one list per burst in record order."""
        runs = []
        for row in rc.read_nco(self.outdir):
            if row["tag"] != job["tag"] or row["cycle"] <= self.after_cycle(job):
                continue
            if row["window"] == 0 or not runs:
                runs.append([])
            runs[-1].append(row)
        return runs

    def check_nco_loop(self, options):
        """The loop's frequency reaches the NCO from data window 4 on: every window from
        there to the end of the burst runs with a non-zero loop frequency."""
        first = int(options.get("from_window", FIRST_LOOP_WINDOW))
        for job, expect in self.expected_jobs():
            if expect not in ("burst", "lost_some") or job.get("nco_loop") is False:
                continue
            name = f"nco loop job {job['index']}"
            runs = self.nco_runs(job)
            nth = self.occurrence(job, nm.LLR_OUTCOMES)
            if nth >= len(runs):
                self.result(name, False, f"{len(runs)} bursts of tag {job['tag']} in rec_nco.txt")
                continue
            windows = {row["window"]: row["freq"] for row in runs[nth]}
            wanted = range(first, int(job["nsym"]) + 1)
            missing = [m for m in wanted if m not in windows]
            zero = [m for m in wanted if windows.get(m) == 0]
            listed = ", ".join(f"{m}: {windows[m] * FREQ_UNIT:+.5f}"
                               for m in sorted(windows) if m >= 1)
            self.result(name, not missing and not zero and len(wanted) > 0,
                        f"loop frequency in spacings by window {{{listed}}}, windows without "
                        f"a record {missing}, at zero {zero}")

    # -------------------------------------------------------------------------
    # Back-end cycles per data symbol
    # -------------------------------------------------------------------------
    def backend_symbols(self):
        """FFT output blocks of rec_backend.txt in order, each as a dict of cycle, tag,
        index, kind, lost, length (cycles to the next block) and the cycles of its first
        and last estimator request."""
        def loader():
            blocks = []
            for words in rc.read_lines(self.outdir, "rec_backend.txt"):
                try:
                    if words[1] == "B":
                        cycle, tag, index, kind, lost = (int(w) for w in [words[0]] + words[2:6])
                        if blocks:
                            blocks[-1]["length"] = cycle - blocks[-1]["cycle"]
                        blocks.append({"cycle": cycle, "tag": tag, "index": index, "kind": kind,
                                       "lost": lost, "length": None, "first": None,
                                       "last": None})
                    elif words[1] == "Q":
                        cycle, tag, index = int(words[0]), int(words[2]), int(words[3])
                        owner = [b for b in blocks[-4:] if b["tag"] == tag and
                                 b["index"] == index and b["kind"] == 1]
                        if owner:
                            owner[-1]["first"] = owner[-1]["first"] or cycle
                            owner[-1]["last"] = cycle
                except (IndexError, ValueError) as error:
                    raise rc.RecordError(f"rec_backend.txt: bad line {' '.join(words)} ({error})")
            return blocks
        return self.load("backend_symbols", loader)

    def strobe_cycle(self, sample):
        rec = self.rf()
        hit = np.nonzero(rec["sample"] == sample)[0]
        return int(rec["cycle"][hit[0]]) if hit.size else None

    def check_backend_rate(self, options):
        """Back-end cycles per data symbol, held to 4,096, in two ways. Where two
        neighbouring FFT blocks left at full rate, the interval between the last estimator
        requests of their symbols is the back end's time for one symbol. A block's output
        runs while the next window is read, so a block that starts later than the arrival
        of that window allows waits for the back end, and the interval from the block
        before it is again the back end's time. Blocks paced by arrival measure nothing.
        No symbol may be lost."""
        bound = int(options.get("max_cycles", SYMBOL_CYCLES))
        slack = int(options.get("slack", 8))
        blocks = self.backend_symbols()
        reads, _, _ = self.apb()
        for job, expect in self.expected_jobs():
            if expect not in nm.LLR_OUTCOMES:
                continue
            name = f"backend rate job {job['index']}"
            burst = self.burst_of(job)
            nsym = int(job["nsym"])
            runs = []
            for block in blocks:
                if block["tag"] != job["tag"] or block["kind"] != 1 or \
                        block["cycle"] <= self.after_cycle(job):
                    continue
                if block["index"] == 1 or not runs:
                    runs.append({})
                runs[-1][block["index"]] = block
            nth = self.occurrence(job, nm.LLR_OUTCOMES)
            if nth >= len(runs) or len(runs[nth]) < nsym:
                self.result(name, False, f"{len(runs[nth]) if nth < len(runs) else 0} data "
                            f"blocks of {nsym} recorded")
                continue
            run = runs[nth]

            # Last request to last request where both blocks left at full rate
            def at_full_rate(m):
                return m in run and run[m]["length"] is not None and \
                    run[m]["length"] <= bound + slack and run[m]["last"] is not None
            full = {m: run[m]["last"] - run[m - 1]["last"] for m in range(2, nsym + 1)
                    if at_full_rate(m) and at_full_rate(m - 1)}
            spans = {m: run[m]["last"] - run[m]["first"] + 1 for m in run
                     if run[m]["first"] is not None}

            # Block starts against the arrival of the window read beside them. The last
            # block is pushed out by the flush or the next burst instead.
            lag = {}
            for m in range(1, nsym):
                arrival = self.strobe_cycle(burst["t0"] + nm.SYM * (m + 1))
                if arrival is not None:
                    lag[m] = run[m]["cycle"] - arrival
            paced = min(lag.values()) if lag else 0
            waiting = {m: run[m]["cycle"] - run[m - 1]["cycle"] for m in range(2, nsym)
                       if m in lag and lag[m] > paced + slack}

            figures = list(full.values()) + list(waiting.values())
            worst = max(figures) if figures else None
            self.result(name, worst is not None and worst <= bound + slack,
                        f"last request to last request at full rate {full}, block intervals "
                        f"in backlog {waiting}, worst {worst}, bound "
                        f"{bound} and {slack} cycles of slack")
            self.figure(f"{name}: first to last request of each symbol "
                        f"{min(spans.values())} to {max(spans.values())} cycles")
            self.figure(f"{name}: block start after its window's arrival "
                        f"{', '.join(f'{m}: {lag[m]}' for m in sorted(lag))} cycles")

            lost = [m for m in range(1, nsym + 1) if run[m]["lost"]]
            beats = [b for b in (self.packet_of(job) or []) if b["lost"]]
            self.result(f"{name} no symbol lost", not lost and not beats,
                        f"lost blocks {lost}, lost LLR beats {len(beats)}")
        counts = [r["data"] for r in reads if r["addr"] == rg.ADDRESS["CNT_LOST_SYMBOL"]]
        if counts:
            self.result("backend rate CNT_LOST_SYMBOL", counts[-1] == 0, f"{counts[-1]}")

    # -------------------------------------------------------------------------
    # Figures of a limit case
    # -------------------------------------------------------------------------
    def figure(self, text):
        print(f"FIGURE {text}")

    def gain_steps(self, first, last):
        """Gain changes in force from sample first to sample last, as (sample, old, new)."""
        rec = self.rf()
        pick = np.nonzero((rec["sample"] >= first) & (rec["sample"] <= last))[0]
        gain = rec["gain"]
        return [(int(rec["sample"][i]), int(gain[i - 1]), int(gain[i]))
                for i in pick if i > 0 and gain[i] != gain[i - 1]]

    def evm_groups(self, job, burst, span):
        """EVM of the design and of the float model over all symbols and over the first
        and the last span symbols, with lost symbols left out on both sides."""
        eq = self.eq()
        bits = self.bits_per_sc(job)
        truth = self.truth_bits(burst, bits)
        nsym = int(job["nsym"])
        chunks = self.eq_symbols(job)
        sync = self.float_receptions()[job["index"]]
        float_values, float_eps_int = None, None
        if sync is not None:
            y = rf.burst_samples(self.rf(), self.case, sync)
            float_eps_int, float_values, _ = rf.receive(y, sync, self.case["registers"],
                                                        int(job["mcs"]), nsym)
        groups = [("all", range(1, nsym + 1))]
        if span:
            groups += [(f"first {span}", range(1, min(span, nsym) + 1)),
                       (f"last {span}", range(max(nsym - span + 1, 1), nsym + 1))]
        texts = []
        for label, symbols in groups:
            rtl_error, float_error, reference, used = 0.0, 0.0, 0.0, 0
            for m in symbols:
                rows = chunks.get(m)
                if rows is None or rows.size != nm.NUM_DATA or np.any(eq["lost"][rows]):
                    continue
                symbol_error, symbol_reference = self.symbol_error(rows, truth[m - 1], bits)
                rtl_error += symbol_error
                reference += symbol_reference
                if float_values is not None:
                    pam = nm.map_bits(truth[m - 1], bits)
                    float_error += float(np.sum(np.abs(float_values[m - 1] - pam) ** 2))
                used += 1
            if used == 0:
                texts.append(f"{label}: no symbol")
                continue
            rtl_db = 10 * np.log10(max(rtl_error, 1e-30) / reference)
            if float_values is None:
                float_text = "float model found no burst"
            else:
                float_db = 10 * np.log10(max(float_error, 1e-30) / reference)
                float_text = f"float {float_db:.2f} dB (eps_int {float_eps_int})"
            texts.append(f"{label} ({used} symbols): RTL {rtl_db:.2f} dB, {float_text}")
        return texts

    def check_figures(self, options):
        """Prints the figures of a limit case: reception, status against the truth,
        first-LLR latency, gain steps over the cyclic prefix and training symbol, and
        EVM against the float model. Figures are not judged, but one that cannot be
        formed fails."""
        rec = self.rf()
        reads, syncs, _ = self.apb()
        span = int(options.get("evm_span", 0))
        for job, expect in self.expected_jobs():
            burst = self.burst_of(job)
            if burst is None:
                continue
            name = f"job {job['index']}"
            float_sync = self.float_receptions()[job["index"]]
            float_text = "float model finds no burst" if float_sync is None else \
                f"float model mask {float_sync['burst_mask']:x}"
            steps = self.gain_steps(burst["timing_index"] - nm.CP, burst["t0"])
            inside = [s for s in steps if s[0] > burst["timing_index"]]
            step_text = ", ".join(f"{g0}->{g1} at {t - burst['timing_index']:+d}"
                                  for t, g0, g1 in steps) or "none"
            self.figure(f"{name}: T0 {burst['t0']}, gain steps over prefix and training "
                        f"(sample from training start) {step_text}, {len(inside)} inside "
                        f"the training symbol, {float_text}")
            if expect not in nm.SYNC_OUTCOMES:
                self.figure(f"{name}: not received")
                continue
            found = [s for s in syncs if s["tag"] == job["tag"]]
            if not found:
                self.result(f"figures {name}", False, "no SYNC snapshot")
                continue
            status = found[self.occurrence(job, nm.SYNC_OUTCOMES)]
            timing = status["timing_index"] - burst["timing_index"]
            frac = ((status["eps_frac"] - burst["eps_frac_reg"] + 32768) % 65536 - 32768) / 65536
            self.figure(f"{name}: received, timing error {timing:+d}, EPS_INT "
                        f"{status['eps_int']} (truth {burst['eps_int']}), eps_frac error "
                        f"{frac:+.4f}, BURST_MASK {status['burst_mask']:x}, METRIC_PEAK "
                        f"{status['metric_peak']:#06x}")
            packet = self.packet_of(job)
            hit = np.nonzero(rec["sample"] == burst["t0"])[0]
            if packet is None or hit.size == 0:
                self.result(f"figures {name}", False, "no packet or T0 strobe not recorded")
                continue
            self.figure(f"{name}: first LLR {packet[0]['cycle'] - int(rec['cycle'][hit[0]])} "
                        f"cycles after T0, last beat at cycle {packet[-1]['cycle']}")
            for text in self.evm_groups(job, burst, span):
                self.figure(f"{name}: EVM {text}")
        for register in options.get("reads", []):
            address = rg.ADDRESS[register]
            values = [f"{r['data']:#x} at {r['cycle']}" for r in reads if r["addr"] == address]
            self.figure(f"{register} reads: {', '.join(values) or 'none'}")

    # -------------------------------------------------------------------------
    # Detections that meet a running search
    # -------------------------------------------------------------------------
    def t0_cycle(self, burst):
        rec = self.rf()
        hit = np.nonzero(rec["sample"] == burst["t0"])[0]
        if hit.size == 0:
            raise rc.RecordError(f"T0 strobe {burst['t0']} not recorded")
        return int(rec["cycle"][hit[0]])

    def polled(self, register):
        reads, _, _ = self.apb()
        address = rg.ADDRESS[register]
        return [(r["cycle"], r["data"]) for r in reads if r["addr"] == address]

    def float_peaks(self, job):
        """Listen peaks of the float model in the job's window, each with the verdict
        of the float fine search. The earlier jobs run first, so that the DC estimates
        are those the job meets."""
        rec = self.rf()
        clip = rf.antenna_clips(rec)
        energy = rf.raw_energy(rec)
        base = int(rec["sample"][0])
        registers = self.case["registers"]
        rx_cfg = registers["RX_CFG"]
        listen_cfg = registers["LISTEN_CFG"]
        fine_cfg = registers["FINE_CFG"]
        jobs, dut = self.float_jobs()
        position = [j["index"] for j in jobs].index(job["index"])
        replay = rf.dcf.DcReplay(rec, self.case, base, dut)
        earlier = rf.acquire_jobs(None, clip, jobs[:position], registers, base, energy,
                                  rec["gain"], replay)
        start = jobs[position]["window_start"] - base
        history = start - nm.PREROLL
        accepted = [sync["t0"] for sync in earlier if sync is not None]
        if accepted:
            history = max(history, accepted[-1] + 1)
        if "preroll_from" in jobs[position]:
            history = max(history, int(jobs[position]["preroll_from"]) - base)
        replay.preroll(history, start)
        listen_y, delayed, delayed_clip = rf.listen_inputs(
            None, clip, registers, history, start + job["window_len"] + listen_cfg["HOLDOFF"] + 1,
            replay)
        peaks = rf.listen(listen_y, start, start + job["window_len"],
                          listen_cfg["THRESH"] / 65536.0, listen_cfg["HOLDOFF"], history,
                          delayed=delayed, with_candidate=True, delayed_clip=delayed_clip,
                          pair_weight=rf.pair_weights(rec["gain"]))
        found = []
        nsym = int(job["nsym"])
        for t0, metric, candidate in peaks:
            front = replay.choose(t0)
            mask = rf.search_mask(energy, rx_cfg["ANT_MASK"], t0, listen_cfg["HOLDOFF"])
            passed = False
            if front["dc"] is not None:
                y = rf.iq_correct(rf.dcf.burst_samples(rec, front), rf.iq_corrections(registers))
                sync = rf.fine_search(y, mask, t0, rx_cfg["SEARCH_WIN"],
                                      fine_cfg["THRESH"] / 65536.0, fine_cfg["DEAD_SHIFT"],
                                      fine_cfg["SAT_LIMIT"], clip,
                                      rf.acq_tune(registers)["CONTRAST"],
                                      rf.final_gain_start(rec["gain"], t0, registers),
                                      overdrive_from=rf.overdrive_start(rec["gain"], t0,
                                                                        registers),
                                      backoff=registers["RX_TUNE"]["BACKOFF"],
                                      ant_mask=rx_cfg["ANT_MASK"])
                passed = sync["pass"]
            if not passed:
                ended = t0 + replay.delay + rf.SEARCH_SAMPLES
                replay.reject(t0, front["pick"], t0, nsym, ended,
                              "search" if front["dc"] is not None else "estimate")
            found.append({"t0": t0 + base, "metric": float(metric), "pass": passed,
                          "candidate": candidate + base})
        return found

    def search_trace(self, job):
        """Polled ACQ_STATE and CNT_FALSE_ALARM, the cycle of T0 and the first search."""
        burst = self.burst_of(job)
        t0_cycle = self.t0_cycle(burst)
        states = [(cycle, rg.unpack("QUEUE_STATUS", data)["ACQ_STATE"])
                  for cycle, data in self.polled("QUEUE_STATUS")]
        counts = self.polled("CNT_FALSE_ALARM")
        early = [cycle for cycle, state in states if state == SEARCH_STATE and cycle < t0_cycle]
        return burst, t0_cycle, states, counts, (early[0] if early else None)

    def float_neighbours(self, job, burst):
        """Float listen peaks of a job, those within the search reach of the burst's
        own T0, and a printable list."""
        peaks = self.float_peaks(job)
        reach = self.case["registers"]["RX_CFG"]["SEARCH_WIN"] // 2
        own = [p for p in peaks if abs(p["t0"] - burst["t0"]) <= reach]
        listed = ", ".join(f"{p['t0']} ({p['metric']:.3f}, {'pass' if p['pass'] else 'fail'})"
                           for p in peaks)
        return peaks, own, listed

    def check_kept(self, options):
        """A weaker burst detected during the search of a stronger false alarm is kept
        and searched once that search has failed."""
        job = self.case["jobs"][options.get("job", 0)]
        name = f"kept job {job['index']}"
        burst, t0_cycle, states, counts, started = self.search_trace(job)

        # Float model: a stronger peak that fails the fine search comes shortly before T0
        peaks, own, listed = self.float_neighbours(job, burst)
        apart = options.get("apart_max", 310)
        stronger = [p for p in peaks if own and 0 < burst["t0"] - p["t0"] <= apart and
                    p["metric"] > own[0]["metric"] and not p["pass"]]
        self.result(f"{name} float listen", bool(own) and bool(stronger),
                    f"T0 {burst['t0']}, peaks {listed or 'none'}")

        # Records: the false alarm's search runs before T0 and past the burst's detection.
        # With prior false alarms, that search is the one after them.
        holdoff = self.case["registers"]["LISTEN_CFG"]["HOLDOFF"]
        prior = options.get("prior_alarms", 0)
        detected = t0_cycle + 4 * (holdoff + DETECT_MARGIN)
        if started is None:
            self.result(f"{name} search before T0", False,
                        f"no SEARCH read before cycle {t0_cycle} in {len(states)} reads")
            return
        still = [c for c, n in counts if c >= detected and n == prior]
        since = [c for c, n in counts if c >= started and n == prior]
        steady = bool(since) and all(state == SEARCH_STATE for cycle, state in states
                                     if since[0] <= cycle <= (still[0] if still else since[0]))
        ended = [c for c, n in counts if c > started and n > prior]
        self.result(f"{name} search before T0", bool(still) and steady,
                    f"SEARCH read at {started}, T0 strobe at {t0_cycle}, {prior} false alarms "
                    f"still at {still[0] if still else None} (detection not before {detected})")
        self.result(f"{name} false alarm ends it", bool(ended),
                    f"CNT_FALSE_ALARM first read above {prior} at "
                    f"{ended[0] if ended else None}, "
                    f"{ended[0] - t0_cycle if ended else None} cycles after T0")

    def check_abort(self, options):
        """A stronger burst detected during the search of a weaker event aborts that search
        and is searched at once."""
        job = self.case["jobs"][options.get("job", 0)]
        name = f"abort job {job['index']}"
        burst, t0_cycle, states, counts, started = self.search_trace(job)

        # Float model: a weaker peak comes before T0
        peaks, own, listed = self.float_neighbours(job, burst)
        weaker = [p for p in peaks if own and p["t0"] < burst["t0"] and
                  p["metric"] < own[0]["metric"]]
        self.result(f"{name} float listen", bool(own) and bool(weaker),
                    f"T0 {burst['t0']}, peaks {listed or 'none'}")

        # Records: one search state from before T0 for longer than a search may take
        budget = options.get("search_cycles", SEARCH_BUDGET)
        if started is None:
            self.result(f"{name} search before T0", False,
                        f"no SEARCH read before cycle {t0_cycle} in {len(states)} reads")
            return
        span = [(cycle, state) for cycle, state in states
                if started <= cycle <= started + budget]
        steady = bool(span) and span[-1][0] >= started + budget - POLL_SLACK and \
            all(state == SEARCH_STATE for _, state in span)
        alarms = [c for c, n in counts if n != 0]
        self.result(f"{name} search restarted", steady and not alarms,
                    f"SEARCH read at {started}, T0 strobe at {t0_cycle}, SEARCH held over "
                    f"{budget} cycles: {steady}, first false alarm read "
                    f"{alarms[0] if alarms else None}")

    # -------------------------------------------------------------------------
    # Gain log of a burst
    # -------------------------------------------------------------------------
    def antenna_steps(self, before):
        """Gain changes at the antenna before a cycle, each as its first sample at the
        new gain and its size in dB."""
        rec = self.rf()
        gain = rec["gain"]
        changes = np.nonzero((gain[1:] != gain[:-1]) & (rec["cycle"][1:] < before))[0] + 1
        return [(int(rec["sample"][i]), bt.clamp_db(int(gain[i]) - int(gain[i - 1])))
                for i in changes]

    def check_gain_log(self, options):
        """SYNC_GAIN read after each job's status against the gain log that the interface
        specification (section 7.1) forms from the gain changes at the antenna and the
        T0 of the search that passed. The jobs listed in overflow must hold more steps
        in their span than the log, and those in pushed_out a full log whose oldest
        step was pushed out before the span. The entries of last, one per job, give
        the index of the log's last step, which must also lie before the AGC freeze."""
        last = options.get("last", [])
        for position, index in enumerate(options.get("jobs", [0])):
            self.gain_log_of(self.case["jobs"][index], index in options.get("overflow", []),
                             index in options.get("pushed_out", []),
                             last[position] if position < len(last) else None)

    def gain_log_of(self, job, overflow, pushed_out=False, last=None):
        name = f"gain log job {job['index']}"
        reads, syncs, _ = self.apb()
        status = [s for s in syncs if s["tag"] == job.get("tag")]
        if not status:
            self.result(name, False, "no status with the job's tag")
            return
        sync_cycle = status[0]["cycle"]

        # T0 of the passing search, the centre of its request plus 1,023
        requests = []
        t0 = None
        for record in rc.read_acq(self.outdir):
            if record["kind"] == "S":
                requests.append(record)
            elif record["kind"] == "F" and record["pass"] and requests and \
                    record["timing_index"] == status[0]["timing_index"]:
                t0 = (requests[-1]["centre"] + nm.N - 1) % (1 << 32)
                break
        if t0 is None:
            self.result(name, False, "no passing search with the status's timing index")
            return

        # Steps at the antenna before the status. The AGC is frozen from the burst's
        # search to the end of the burst.
        steps = self.antenna_steps(sync_cycle)
        log, full = bt.burst_gain_log(steps, t0)
        span = [index for index, _ in steps
                if (index - (t0 - bt.BURST_LEAD)) % (1 << 32) < (1 << 31)]
        detail = (f"{len(span)} steps from T0 - 1343 = {t0 - bt.BURST_LEAD} (T0 {t0}), "
                  f"first {span[0] if span else None}, last {span[-1] if span else None}, "
                  f"log of {bt.GAIN_LOG_DEPTH}")
        if overflow:
            self.result(f"{name} overflow reached", full,
                        detail if full else f"gain log overflow not reached: {detail}")

        # A full log whose oldest step lies outside the span pushed that step out
        if pushed_out:
            older = [index for index, _ in steps if index not in span]
            reached = len(span) == bt.GAIN_LOG_DEPTH and bool(older)
            self.result(f"{name} step pushed out before the span", reached,
                        f"{detail}, newest step before the span {older[-1] if older else None}")

        values = [r["data"] for r in reads
                  if r["addr"] == rg.ADDRESS["SYNC_GAIN"] and r["cycle"] > sync_cycle]
        if not values:
            self.result(f"{name} SYNC_GAIN", False, "no SYNC_GAIN read after the status")
            return
        fields = rg.unpack("SYNC_GAIN", values[0])
        expected = {"STEPS": len(log), "LOG_FULL": int(full), "TAG": job["tag"]}
        seen = {key: fields[key] for key in expected}
        self.result(f"{name} SYNC_GAIN", seen == expected,
                    f"read {values[0]:#010x} {seen}, expected {expected}")
        if last is not None:
            self.last_step_of(job, t0, log, last)

    def last_step_of(self, job, t0, log, last):
        """Last step of a burst's gain log against its expected index and the freeze
        of the AGC (interface specification, section 7). A step of the loop reaches the
        antenna at most LATENCY + 4 samples after the candidate that froze the AGC, and
        a restore of a listen-antenna fault at most LATENCY + 5. The float model's
        candidate must lie candidate samples before T0, so that the stimulus puts the
        freeze where the case intends."""
        name = f"gain log job {job['index']}"
        latency = int(self.case["registers"]["AGC_LIMITS"]["LATENCY"])
        reach = latency + (5 if last.get("restore") else 4)
        peaks = [p for p in self.float_peaks(job) if p["t0"] == t0]
        candidate = peaks[0]["candidate"] if peaks else None
        self.result(f"{name} float candidate",
                    candidate is not None and t0 - candidate == last.get("candidate", 0),
                    f"candidate {candidate}, T0 {t0}, expected "
                    f"{last.get('candidate', 0)} samples before T0"
                    if peaks else f"no float listen peak at T0 {t0}")
        index = log[-1][0] if log else None
        bound = t0 + reach if candidate is None else min(t0, candidate) + reach
        within = index is not None and (index - (t0 - bt.BURST_LEAD)) % (1 << 32) < \
            (1 << 31) and (bound - index) % (1 << 32) < (1 << 31)
        self.result(f"{name} last step", index == last["index"] and within,
                    f"STEP_INDEX {index}, expected {last['index']}, allowed "
                    f"{t0 - bt.BURST_LEAD} to {bound} (T0 {t0} + {reach})")

    # -------------------------------------------------------------------------
    # FFT
    # -------------------------------------------------------------------------
    def check_fft(self, options):
        inputs, outputs, _ = rc.read_fft(self.outdir)
        block = nm.NUM_ANT * nm.N
        blocks = min(inputs.shape[0] // block, outputs.shape[0] // block)
        self.result("fft blocks recorded", blocks > 0,
                    f"{inputs.shape[0]} inputs, {outputs.shape[0]} outputs")
        worst = None
        faults = []
        for k in range(blocks):
            x = np.zeros((nm.NUM_ANT, nm.N), dtype=complex)
            chunk = inputs[k * block:(k + 1) * block]
            x[chunk[:, 0], chunk[:, 1]] = chunk[:, 2] + 1j * chunk[:, 3]
            counts = np.zeros((nm.NUM_ANT, nm.N), dtype=int)
            np.add.at(counts, (chunk[:, 0], chunk[:, 1]), 1)
            if np.any(counts != 1):
                faults.append(f"block {k}: input offsets not each seen once per antenna")
            out = outputs[k * block:(k + 1) * block]
            y = np.zeros((nm.NUM_ANT, nm.N), dtype=complex)
            y[out[:, 0], out[:, 1]] = out[:, 2] + 1j * out[:, 3]
            exponent = int(out[0, 4])
            if np.any(out[:, 4] != exponent):
                faults.append(f"block {k}: exponent changes inside the block")
            natural = np.all(out[:, 1].reshape(nm.N, nm.NUM_ANT) ==
                             np.arange(nm.N)[:, None])
            if not natural:
                faults.append(f"block {k}: bins not in natural order")
            reference = np.fft.fft(x, axis=1) * 2.0 / 2.0 ** exponent
            good = np.zeros((nm.NUM_ANT, nm.N), dtype=bool)
            good[out[:, 0], out[:, 1]] = out[:, 5] == 0
            signal = np.sum(np.abs(reference[good]) ** 2)
            noise = np.sum(np.abs(y[good] - reference[good]) ** 2)
            if signal == 0:
                continue
            sqnr = 10 * np.log10(signal / max(noise, 1e-30))
            worst = sqnr if worst is None else min(worst, sqnr)
        self.result("fft order and exponent", not faults, "; ".join(faults[:5]))
        bound = options.get("sqnr_db", 50.0)
        self.result("fft sqnr", worst is not None and worst >= bound,
                    f"worst block {worst if worst is None else round(worst, 1)} dB, "
                    f"bound {bound} dB")

    def check_fft_sat(self, options):
        """Saturated FFT blocks of each job, from the bit-true FFT on the recorded inputs,
        against FFT_SAT, ERROR and the CNT_FFT_SAT step read after the job."""
        import fft_bittrue as fb
        inputs, outputs, starts = rc.read_fft(self.outdir)
        block = nm.NUM_ANT * nm.N
        blocks = min(inputs.shape[0] // block, outputs.shape[0] // block, len(starts))
        self.result("fft_sat blocks recorded", blocks > 0,
                    f"{len(starts)} blocks started, {outputs.shape[0]} outputs")
        rx_cfg = self.case["registers"]["RX_CFG"]
        jobs = [j for j, e in self.expected_jobs() if e in nm.LLR_OUTCOMES]
        masks = {j["tag"]: j.get("burst_mask", rx_cfg["ANT_MASK"]) for j in jobs}
        predicted = {j["tag"]: 0 for j in jobs}
        faults = []
        for k in range(blocks):
            tag, index, kind = starts[k]
            if kind == FLUSH_KIND or tag not in predicted:
                continue
            chunk = inputs[k * block:(k + 1) * block]
            out = outputs[k * block:(k + 1) * block]
            exponent = int(out[0, 4])
            any_sat = False
            for a in range(nm.NUM_ANT):
                x_re = np.zeros(nm.N, dtype=np.int64)
                x_im = np.zeros(nm.N, dtype=np.int64)
                rows = chunk[chunk[:, 0] == a]
                x_re[rows[:, 1]] = rows[:, 2]
                x_im[rows[:, 1]] = rows[:, 3]
                _, _, sat = fb.fft_block(x_re, x_im, exponent)
                seen = np.zeros(nm.N, dtype=bool)
                mine = out[out[:, 0] == a]
                seen[mine[:, 1]] = mine[:, 5] != 0
                if not np.array_equal(sat, seen):
                    faults.append(f"tag {tag} block {index} antenna {a}: {int(sat.sum())} bins "
                                  f"saturate in the model, {int(seen.sum())} flagged")
                any_sat |= bool(sat.any()) and bool((masks[tag] >> a) & 1)
            predicted[tag] += int(any_sat)
        self.result("fft_sat flags", not faults, "; ".join(faults[:6]))

        # One ERR_STATUS, IRQ_STATUS and CNT_FFT_SAT read after each job, in job order
        errors = [data for _, data in self.polled("ERR_STATUS")]
        events = [data for _, data in self.polled("IRQ_STATUS")]
        counts = [data for _, data in self.polled("CNT_FFT_SAT")]
        previous = 0
        for position, job in enumerate(jobs):
            name = f"fft_sat job {job['index']}"
            if position >= min(len(errors), len(events), len(counts)):
                self.result(name, False, "no reads after the job")
                continue
            blocks_sat = predicted[job["tag"]]
            flag = (errors[position] >> rg.ERR_BITS["FFT_SAT"]) & 1
            error = (events[position] >> rg.IRQ_BITS["ERROR"]) & 1
            step = counts[position] - previous
            previous = counts[position]
            ok = flag == int(blocks_sat > 0) and error == int(blocks_sat > 0) and \
                step == blocks_sat
            self.result(name, ok, f"{blocks_sat} saturated symbols in the model, FFT_SAT "
                        f"{flag}, ERROR {error}, CNT_FFT_SAT step {step}")

    # -------------------------------------------------------------------------
    # Bit-true back end
    # -------------------------------------------------------------------------
    def check_backend(self, options):
        import bt_backend_check
        bt_backend_check.check(self, options)

    # -------------------------------------------------------------------------
    # Fine search against the bit-true engine
    # -------------------------------------------------------------------------
    def check_fine_bittrue(self, options):
        """METRIC_PEAK and SYNC_POWERx of each job against the bit-true fine engine on
        the recorded samples conditioned as the interface specification (section 7.2)
        gives, with the bit-true DC estimate and the gain log of the searched T0."""
        _, syncs, _ = self.apb()
        rec = self.rf()
        if rec["sample"][0] != 0:
            raise rc.RecordError("rec_rf.txt does not start at stimulus sample 0")
        registers = self.case["registers"]
        rx_cfg = registers["RX_CFG"]
        fine_cfg = registers["FINE_CFG"]
        scaled = bool(registers["AGC_CFG"].get("DC_SCALED", 0))
        metric_tol = float(options.get("metric_tol", 0.02))
        power_tol = float(options.get("power_tol", 0.02))
        for index in options.get("jobs", [0]):
            job = self.case["jobs"][index]
            name = f"fine_bittrue job {index}"
            found = [s for s in syncs if s["tag"] == job["tag"]]
            if not found:
                self.result(name, False, f"no SYNC snapshot with tag {job['tag']}")
                continue
            status = found[0]
            detection, request, _ = self.searched_detection(status)
            t0 = detection["peak_index"]
            chosen = ds.run(rec, self.case, self.detections_before(job, t0), exact=True,
                            windows=self.preroll_windows(job))
            if not chosen or chosen[-1]["dc"] is None:
                self.result(name, False, f"DC replay chose no estimate for T0 {t0}")
                continue
            front = chosen[-1]
            log = front["log"]
            y_re = np.zeros(rec["raw_re"].shape, dtype=np.int64)
            y_im = np.zeros(rec["raw_im"].shape, dtype=np.int64)
            clip = np.zeros(rec["raw_re"].shape, dtype=bool)
            for a in range(nm.NUM_ANT):
                corr = registers[f"IQ_CORR{a}"]
                dc = (front["dc"][2 * a], front["dc"][2 * a + 1])
                y_re[a], y_im[a], clip[a] = bt.condition(
                    rec["raw_re"][a], rec["raw_im"][a], dc, rg.signed(corr["GAIN"], 16),
                    rg.signed(corr["PHASE"], 16), index=rec["sample"], log=log,
                    dc_scaled=scaled)
            boundary = bt.overdrive_boundary(log, registers["AGC_CFG"]["TARGET"])
            model = bt.fine_search(y_re, y_im, clip, 0, t0, rx_cfg["SEARCH_WIN"],
                                   request["ant_mask"], fine_cfg["THRESH"],
                                   fine_cfg["DEAD_SHIFT"], fine_cfg["SAT_LIMIT"],
                                   rf.acq_tune(registers)["CONTRAST"], bool(log),
                                   log[-1][0] if log else 0, *boundary,
                                   backoff=registers["RX_TUNE"]["BACKOFF"],
                                   ant_mask=rx_cfg["ANT_MASK"])
            steps = ", ".join(f"{i} ({db:+d})" for i, db in log)
            print(f"INFO {name}: T0 {t0}, gain log {steps or 'empty'}, model timing "
                  f"{model['timing_index']}, status timing {status['timing_index']}, "
                  f"clips {model['clip_count']}, early {model['early_clip_count']}, "
                  f"overdrive {model['overdrive_clip_count']} before "
                  f"{boundary[1] if boundary[0] else 'no boundary'}, "
                  f"sat mask {model['sat_mask']:x}")
            expected = model["metric_peak"]
            error = (status["metric_peak"] - expected) / max(expected, 1)
            self.result(f"{name} METRIC_PEAK", abs(error) <= metric_tol,
                        f"{status['metric_peak']} vs {expected} ({100 * error:+.2f} %, "
                        f"tolerance {100 * metric_tol:.1f} %)")
            for a in range(nm.NUM_ANT):
                if not (request["ant_mask"] >> a) & 1:
                    continue
                expected = model["power"][a]
                error = (status["power"][a] - expected) / max(expected, 1)
                self.result(f"{name} POWER{a}", abs(error) <= power_tol,
                            f"{status['power'][a]} vs {expected} ({100 * error:+.2f} %, "
                            f"tolerance {100 * power_tol:.1f} %)")

    def preroll_windows(self, last):
        """PREROLL of every job up to last, as the float model starts them."""
        windows = []
        for job in self.case["jobs"][:last["index"] + 1]:
            start = int(job["window_start"])
            windows.append((int(job.get("preroll_from", start - nm.PREROLL)), start))
        return windows

    def detections_before(self, job, t0):
        """The detections that the float model ends before a job's detection at t0,
        with the outcome of its own search, and that detection as passing. Of the
        job's own, only the false alarms before the reach of its search count."""
        base = self.rf_base()
        nsym = {j["index"]: int(j["nsym"]) for j in self.case["jobs"]}
        reach = self.case["registers"]["RX_CFG"]["SEARCH_WIN"]
        bursts = []
        for outcome in self.float_outcomes():
            own = outcome["job"] == job["index"]
            if outcome["job"] > job["index"] or own and \
                    (outcome["passed"] or outcome["last_t0"] + base >= t0 - reach):
                continue
            ended = outcome["ended"]
            bursts.append({"t0": outcome["t0"] + base, "nsym": nsym[outcome["job"]],
                           "passed": outcome["passed"],
                           "last_t0": outcome["last_t0"] + base,
                           "search": outcome["reason"] != "mask",
                           "end": None if ended is None else ended + base})
        bursts.append({"t0": t0, "nsym": int(job["nsym"])})
        return [{k: v for k, v in b.items() if v is not None} for b in bursts]

    # -------------------------------------------------------------------------
    # Late jobs
    # -------------------------------------------------------------------------
    def check_late_history(self, options):
        """Jobs pushed late, one per reset, each PREROLL starting at its preroll_from.
        No detection may lie within 1,024 samples of the start of capture, no search
        may pass, and every search of the job counts in CNT_FALSE_ALARM."""
        rises = [cycle for cycle, level in rc.read_reset(self.outdir) if level == "high"]
        records = self.acq()
        reads, _, _ = self.apb()
        alarms = [r for r in reads if r["addr"] == rg.ADDRESS["CNT_FALSE_ALARM"]]
        jobs = self.case["jobs"]
        if len(rises) != len(jobs):
            raise rc.RecordError(f"{len(rises)} reset releases for {len(jobs)} jobs")
        for k, job in enumerate(jobs):
            name = f"late_history job {k}"
            low = rises[k]
            high = rises[k + 1] if k + 1 < len(rises) else float("inf")
            own = [r for r in records if low <= r["cycle"] < high]
            capture = (int(job["preroll_from"]) - int(job.get("sample_base", 0))) % 2 ** 32
            leads = [(r["peak_index"] - capture) % 2 ** 32 for r in own if r["kind"] == "D"]
            early = [lead for lead in leads if lead < nm.N or lead >= 2 ** 31]
            self.result(f"{name} detections after a symbol of capture", not early,
                        f"{len(leads)} detections, earliest "
                        f"{min(leads) if leads else '-'} samples after capture start")
            searches = sum(1 for r in own if r["kind"] == "S")
            failed = sum(1 for r in own if r["kind"] == "F" and not r["pass"])
            passed = sum(1 for r in own if r["kind"] == "F" and r["pass"])
            counted = [r["data"] for r in alarms if low <= r["cycle"] < high]
            if not counted:
                self.result(f"{name} CNT_FALSE_ALARM", False, "not read")
                continue
            self.result(f"{name} CNT_FALSE_ALARM", passed == 0 and counted[-1] == failed,
                        f"{counted[-1]} false alarms, {failed} failed and {passed} passed "
                        f"of {searches} searches")

    def check_search_fails(self, options):
        """For each job of jobs, the burst's own detection is searched and fails: a search
        request whose peak (centre plus 1,023) lies within peak_tol samples of the burst's
        T0 ends with a result, and the sequencer accepts no search of the case. The
        engine's pass bit alone does not decide, because a search without a DC estimate
        passes in the fine engine and fails in the sequencer."""
        low, high = options.get("peak_tol", [-8, 24])
        rises = [cycle for cycle, level in rc.read_reset(self.outdir) if level == "high"]
        start = rises[-1] if rises else -1
        records = [r for r in self.acq() if r["cycle"] > start]
        rejected, detail = self.searches_rejected(records)
        for index in options.get("jobs", [0]):
            job = self.case["jobs"][index]
            t0 = self.burst_of(job)["t0"] - (self.dut_base() if job.get("after_reset") else 0)
            outcomes = []
            for k, request in enumerate(records):
                lead = (request.get("centre", 0) + CENTRE_LAG - t0 + 2 ** 31) % 2 ** 32 - 2 ** 31
                if request["kind"] != "S" or not low <= lead <= high:
                    continue
                results = [r for r in records[k + 1:] if r["kind"] == "F"]
                outcomes.append((lead, results[0]["pass"] if results else None))
            ended = [lead for lead, result in outcomes if result is not None]
            self.result(f"search_fails job {index}", bool(ended) and rejected,
                        f"searches of peaks at T0 + lead (lead, engine pass): {outcomes}, "
                        f"{detail}")

    def searches_rejected(self, records):
        """The sequencer rejected every search result of records: no SYNC_DONE or status
        snapshot, and a CNT_FALSE_ALARM read after the last result counts them all."""
        reads, syncs, irqs = self.apb()
        events = 0
        for record in irqs:
            events |= record["status"]
        for record in reads:
            if record["addr"] == rg.ADDRESS["IRQ_STATUS"]:
                events |= record["data"]
        synced = bool(syncs) or bool(events & 1 << rg.IRQ_BITS["SYNC_DONE"])
        results = [r for r in records if r["kind"] == "F"]
        last = results[-1]["cycle"] if results else -1
        counted = [r["data"] for r in reads if r["addr"] == rg.ADDRESS["CNT_FALSE_ALARM"] and
                   r["cycle"] > last]
        rejected = not synced and bool(counted) and counted[-1] >= len(results)
        detail = (f"{len(results)} search results, CNT_FALSE_ALARM "
                  f"{counted[-1] if counted else 'not read after them'}, "
                  f"{'a burst accepted' if synced else 'no SYNC_DONE'}")
        return rejected, detail

    # -------------------------------------------------------------------------
    # Run
    # -------------------------------------------------------------------------
    def run(self):
        try:
            with open(os.path.join(self.outdir, "case.json")) as handle:
                self.case = json.load(handle)
            with open(os.path.join(self.outdir, "truth.json")) as handle:
                self.truth = json.load(handle)
        except (OSError, ValueError) as error:
            self.result("case files", False, str(error))
            return
        checks = self.case.get("checks", {})
        table = [("sync", self.check_sync), ("irq", self.check_irq), ("err", self.check_err),
                 ("reads", self.check_reads), ("snapshot", self.check_snapshot),
                 ("acq", self.check_acq), ("outcomes", self.check_outcomes),
                 ("model_outcome", self.check_model_outcome),
                 ("received_or_rejected", self.check_received_or_rejected),
                 ("framing", self.check_framing),
                 ("ber", self.check_ber), ("evm", self.check_evm),
                 ("evm_dc", self.check_evm_dc), ("dc_band", self.check_dc_band),
                 ("demap", self.check_demap), ("latency", self.check_latency),
                 ("kept", self.check_kept), ("abort", self.check_abort),
                 ("gain_log", self.check_gain_log),
                 ("restart_dc", self.check_restart_dc), ("log_wait", self.check_log_wait),
                 ("dc_power", self.check_dc_power), ("dc_true", self.check_dc_true),
                 ("fft", self.check_fft), ("fft_sat", self.check_fft_sat),
                 ("backend", self.check_backend), ("figures", self.check_figures),
                 ("nco_loop", self.check_nco_loop), ("backend_rate", self.check_backend_rate),
                 ("late_history", self.check_late_history), ("fine_bittrue", self.check_fine_bittrue)]
        table.append(("evm_float", self.check_evm_float))
        table.append(("search_fails", self.check_search_fails))
        known = {key for key, _ in table}
        for key in checks:
            if key not in known:
                self.result(f"check {key}", False, "unknown check")
        for key, function in table:
            if key in checks and checks[key] is not False:
                options = checks[key] if isinstance(checks[key], dict) else {}
                self.guarded(key, function, options)


def main(argv):
    if len(argv) != 2:
        print("usage: check.py <outdir>", file=sys.stderr)
        return 2
    checker = Checker(argv[1])
    checker.run()
    print(f"{checker.passed} passed, {checker.failed} failed")
    return 0 if checker.failed == 0 and checker.passed > 0 else 1


if __name__ == "__main__":
    sys.exit(main(sys.argv))
