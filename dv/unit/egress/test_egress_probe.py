"""Corner-case tests of the egress queue."""

import ame_sim


def test_egress_probe():
    ame_sim.run(
        "egress_probe_tb",
        "ame_egress",
        ame_sim.rtl("ame_pkg", "ame_ram_sp", "ame_egress"),
        name="rv1_egress_probe",
        expect_tests=3,
    )
