"""Unit tests of ame_ingress."""

import ame_sim

SOURCES = ame_sim.rtl("ame_pkg", "ame_ram_sp", "ame_ingress")


def test_ingress():
    ame_sim.run("ingress_tb", "ame_ingress", SOURCES, expect_tests=9)
