"""Joined reads of the scratchpad bank model"""

import random

from tb.spm_ports import GRANT_TO_RVALID, PORTS, WORD_BITS, PortGroup, SpmPorts, bank_of

A0 = PORTS["SPM_PORT_A0"]
A_SECOND0 = PORTS["SPM_PORT_A_SECOND0"]
B0 = PORTS["SPM_PORT_B0"]
LANES = A_SECOND0 - A0


class Signal:
    def __init__(self):
        self.value = 0


def read_group(name, lanes, first):
    signals = {field: Signal() for field in ("valid", "ready", "addr", "rvalid", "rdata")}
    return PortGroup(name, "read", lanes, signals, operand=True, first=first)


def bank_model(joins=True):
    groups = [read_group("a", LANES, A0), read_group("a_second", LANES, A_SECOND0), read_group("b", 8, B0)]
    spm = SpmPorts(None, groups, random.Random(1), joins=joins)
    spm.banks = True
    spm.quiet = False
    for word in range(64):
        spm.image.write(32 * word, bytes([word]) * 32)
    return spm


def by_number(spm, number):
    return next(port for port in spm.operand_ports if port.number == number)


def queue_reads(spm, cycle, reads):
    """Accept one read per (port number, word) in the given cycle."""
    for number, word in reads:
        port = by_number(spm, number)
        group = next(group for group in spm.groups if port in group.ports)
        spm._accept(group, port, (word, 0), cycle)


def run(spm, first, last):
    """Drive the cycles and return, per port number, the cycles and data of its responses."""
    returned = {}
    for cycle in range(first, last + 1):
        spm.drive(cycle)
        for group in spm.groups:
            rvalid = group.signals["rvalid"].value
            rdata = group.signals["rdata"].value
            for lane in range(group.lanes):
                if rvalid >> lane & 1:
                    word = rdata >> (WORD_BITS * lane) & ((1 << WORD_BITS) - 1)
                    returned.setdefault(group.first + lane, []).append((cycle, word))
    return returned


def test_second_ports_join_the_granted_read():
    spm = bank_model()
    word = 5
    queue_reads(spm, 1, [(A_SECOND0, word), (A_SECOND0 + 1, word), (A_SECOND0 + 4, word)])
    returned = run(spm, 2, 12)

    # One grant, two joins, all three answered together with the same word
    ports = [by_number(spm, A_SECOND0 + lane) for lane in (0, 1, 4)]
    assert [port.bank_grants for port in ports] == [1, 0, 0]
    assert [port.joined for port in ports] == [0, 1, 1]
    answers = [returned[port.number] for port in ports]
    assert answers[0] == answers[1] == answers[2] == [(2 + GRANT_TO_RVALID, spm.read_word(word))]

    # The round robin moved past the granted port only
    assert spm.bank_next[bank_of(word)] == A_SECOND0 + 1


def test_first_port_grant_is_not_joined():
    spm = bank_model()
    word = 9
    queue_reads(spm, 1, [(A0 + 3, word), (A_SECOND0 + 2, word), (A_SECOND0 + 7, word)])
    run(spm, 2, 2)

    # The first port of lane 3 wins the round robin and serves nobody else
    assert by_number(spm, A0 + 3).bank_grants == 1
    assert all(not by_number(spm, A_SECOND0 + lane).joined for lane in (2, 7))
    assert all(by_number(spm, A_SECOND0 + lane).bank_queue for lane in (2, 7))

    # The next cycle's grant goes to a second port, which serves the other
    run(spm, 3, 3)
    assert by_number(spm, A_SECOND0 + 2).bank_grants == 1
    assert by_number(spm, A_SECOND0 + 7).joined == 1


def test_other_word_and_later_request_wait():
    spm = bank_model()
    word = 3
    other = next(w for w in range(32, 1024) if bank_of(w) == bank_of(word))
    queue_reads(spm, 1, [(A_SECOND0, word), (A_SECOND0 + 1, other)])
    queue_reads(spm, 2, [(A_SECOND0 + 2, word)])
    run(spm, 2, 2)

    # A read of another word in the bank and a read that reaches its head
    # only next cycle are left for later grants
    assert by_number(spm, A_SECOND0).bank_grants == 1
    assert by_number(spm, A_SECOND0 + 1).bank_queue and not by_number(spm, A_SECOND0 + 1).joined
    assert by_number(spm, A_SECOND0 + 2).bank_queue and not by_number(spm, A_SECOND0 + 2).joined


def test_joins_off_grants_each_read():
    spm = bank_model(joins=False)
    word = 5
    queue_reads(spm, 1, [(A_SECOND0 + lane, word) for lane in range(LANES)])
    returned = run(spm, 2, 2 + LANES + GRANT_TO_RVALID)
    assert sum(port.joined for port in spm.operand_ports) == 0
    cycles = sorted(cycle for lane in range(LANES) for cycle, _ in returned[A_SECOND0 + lane])
    assert cycles == list(range(2 + GRANT_TO_RVALID, 2 + GRANT_TO_RVALID + LANES))
