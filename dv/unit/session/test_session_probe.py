"""Corner-case tests of the session stage."""

import ame_sim


def test_session_probe():
    ame_sim.run(
        "session_probe_tb",
        "ame_session",
        ame_sim.rtl("ame_pkg", "ame_session"),
        name="rv1_session_probe",
        expect_tests=2,
    )
