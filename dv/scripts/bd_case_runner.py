"""Run named testbench cases in parallel and report each as it finishes."""
import concurrent.futures
import multiprocessing
import os
import subprocess
import sys


def run_cases(unit, run_named, names, seed_base, jobs=None, order=None):
    """Run run_named(name, seed) for every case; return the exit status for the unit.

    run_named returns (errors, info). A case whose checker raises counts as failed.
    A case's seed follows its place in order, so a subset runs on the same seeds.
    """
    order = order or names
    workers = jobs or int(os.environ.get('JOBS', '0') or 0) or min(4, os.cpu_count() or 1)
    passed = failed = 0
    context = multiprocessing.get_context('fork')
    with concurrent.futures.ProcessPoolExecutor(workers, mp_context=context) as pool:
        jobs_by_future = {}
        for name in names:
            print('%s case %s started' % (unit, name), flush=True)
            jobs_by_future[pool.submit(run_named, name, seed_base + order.index(name))] = name
        for job in concurrent.futures.as_completed(jobs_by_future):
            name = jobs_by_future[job]
            # A checker that trips over malformed output counts as a failed case
            try:
                errors, info = job.result()
            except Exception as exc:
                errors, info = ['checker raised %r' % exc], 'output could not be checked'
            if errors:
                failed += 1
                print('  FAIL %s: %s' % (name, info))
                for e in errors[:10]:
                    print('    ' + e)
            else:
                passed += 1
                print('  pass %s: %s' % (name, info), flush=True)
    print('%d passed, %d failed' % (passed, failed), flush=True)
    return 1 if failed else 0


def simulate(args, log, parse_log):
    """Run the simulator and parse its log; return (errors, record).

    A simulator that stops early, on an assertion or $fatal, gives no record.
    """
    proc = subprocess.run(args, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    if proc.returncode != 0:
        tail = [ln for ln in proc.stdout.splitlines() if ln.strip()][-4:]
        return ['simulator stopped with status %d' % proc.returncode] + tail, None
    record = parse_log(log)
    errors = ['cycle watchdog expired'] if record['W'] else []
    return errors, record


def main_for(unit, cases, run_case, seed_base):
    """Command line entry: simulator, work folder, then optional case names."""
    simv, workdir = sys.argv[1], sys.argv[2]
    names = sys.argv[3:] or list(cases)
    unknown = [n for n in names if n not in cases]
    if unknown:
        print('unknown %s cases: %s' % (unit, ' '.join(unknown)))
        sys.exit(1)
    # Case tables hold lambdas, which cannot be pickled, so the forked workers
    # find the table through this module instead of through the call
    _SETUP.update(cases=cases, run_case=run_case, simv=simv, workdir=workdir)
    sys.exit(run_cases(unit, _run_one, names, seed_base, order=list(cases)))


_SETUP = {}


def _run_one(name, seed):
    return _SETUP['run_case'](name, _SETUP['cases'][name], _SETUP['simv'], _SETUP['workdir'], seed)
