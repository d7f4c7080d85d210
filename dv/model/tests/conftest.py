import pathlib
import sys

import pytest

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1]))


@pytest.hookimpl(trylast=True)
def pytest_sessionfinish(session, exitstatus):
    # A skipped or expected-to-fail test checks nothing, so the run fails on one.
    reporter = session.config.pluginmanager.get_plugin("terminalreporter")
    if reporter is None or exitstatus != pytest.ExitCode.OK:
        return
    unchecked = [report.nodeid for kind in ("skipped", "xfailed", "xpassed")
                 for report in reporter.stats.get(kind, [])]
    if unchecked:
        reporter.write_line(f"FAIL: {len(unchecked)} tests ran no check: {', '.join(unchecked)}")
        session.exitstatus = pytest.ExitCode.TESTS_FAILED
