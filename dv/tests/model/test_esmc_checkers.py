"""The ESMC stream checks of the top-level tests against made-up streams: quiet on good ones."""

import sys
from pathlib import Path
from dataclasses import replace
from types import SimpleNamespace

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1] / "model"))
sys.path.insert(0, str(HERE.parent / "top"))
sys.path.insert(0, str(HERE.parent / "top_esmc"))

from sqmodel import esmc  # noqa: E402
from sqmodel.esmc import QL_DNU, QL_SSU_A, QL_SSU_B, EsmcConfig, EsmcPort, ReceivedPdu  # noqa: E402
from sqmodel.link import CYCLE_FS  # noqa: E402

PERIOD = 4000
CYCLES = 20 * PERIOD
RECOVERY_AT = 30_010
LAG = 20


def _stream(mutate=None):
    """A block with TX on: LISTENING with the free-run QL, the recovery port from RECOVERY_AT."""
    import env as top_env
    import esmcenv
    clock = top_env.BlockClock(64000)
    clock.edges.extend(n * CYCLE_FS for n in range(CYCLES))
    failures = []
    env = SimpleNamespace(clock=clock, parameters=dict(PPS_PERIOD_NS=64000), failures=failures,
                          fail=failures.append,
                          pps_times=[n * PERIOD * CYCLE_FS for n in range(1, CYCLES // PERIOD)])
    partner = esmc.EsmcPartner()
    track = esmcenv.EsmcTrack(env, partner)
    cfg = esmcenv.reset_config()
    on = replace(cfg, tx_enable=True, free_run_ql=QL_SSU_B, holdover_ql=QL_SSU_A)
    track.configs.append((10, on))
    for cycle in range(100, CYCLES, 256):
        recovery = cycle >= RECOVERY_AT
        track.polls.append(esmcenv.Poll(cycle, 1 if recovery else 0, 0, int(recovery), 0,
                                        8 if recovery else 4, 1))
    port = EsmcPort(0, EsmcConfig(tx_enable=True, mac=cfg.mac, clock_identity=cfg.clock_identity))
    port.set_block(QL_SSU_B)
    port.set_link(True)
    sends = [(12, None)] + [(t, "tick") for t in range(PERIOD, CYCLES, PERIOD)] + \
        [(RECOVERY_AT, "recovery")]
    sends.sort()
    out = []
    for cycle, what in sends:
        if what == "tick":
            port.pps()
        elif what == "recovery":
            port.set_recovery(True)
        for pdu in port.drain():
            out.append([cycle + LAG, pdu.pdu])
    if mutate:
        mutate(out)
    for cycle, frame in out:
        partner.received.append(ReceivedPdu(cycle * CYCLE_FS, cycle * CYCLE_FS + 4 * CYCLE_FS,
                                            frame, esmc.parse(frame)))
    checked = track.check_pdus("made up")
    track.check_timing("made up", checked)
    return failures, checked


def test_esmc_stream_good():
    failures, checked = _stream()
    assert failures == [], failures
    qls = [ql for _, ql, _, _ in checked]
    assert qls[0] == QL_SSU_B and qls[-1] == QL_DNU and len(checked) == 21


def test_esmc_stream_catches_wrong_ql():
    def wrong(out):
        out[3][1] = esmc.build_pdu(out[3][1][6:12], QL_SSU_A)
    assert _stream(wrong)[0]


def test_esmc_stream_catches_missing_event_flag():
    def flag(out):
        n = next(i for i, (_, f) in enumerate(out) if f[27] == QL_DNU)
        out[n][1] = out[n][1][:20] + bytes([0x10]) + out[n][1][21:]
    assert _stream(flag)[0]


def test_esmc_stream_catches_late_event():
    def late(out):
        # the change waits for the next tick's PDU
        n = next(i for i, (_, f) in enumerate(out) if f[27] == QL_DNU)
        del out[n]
        out[n][1] = out[n][1][:20] + bytes([0x18]) + out[n][1][21:]
    failures = _stream(late)[0]
    assert len(failures) == 1 and "event PDU" in failures[0], failures


def test_esmc_stream_catches_missing_tick_and_flood():
    def drop(out):
        del out[5]
    assert any("PPS edge" in f for f in _stream(drop)[0])

    def flood(out):
        cycle, frame = out[6]
        out[7:7] = [[cycle + 50 * k, frame] for k in range(1, 11)]
    assert _stream(flood)[0]


def test_esmc_stream_catches_dnu_while_listening():
    def early(out):
        out[2][1] = esmc.build_pdu(out[2][1][6:12], QL_DNU, True)
    assert _stream(early)[0]


def test_esmc_model_port_takes_the_pps_period():
    import esmcenv
    env = SimpleNamespace(parameters=dict(PPS_PERIOD_NS=64000))
    port = esmcenv.model_port(env, EsmcConfig(rx_enable=True, timeout=2))
    port.set_link(True)
    port.receive(esmc.build_pdu(bytes(6), QL_SSU_A))
    # a tick 247 cycles after a counted one, as a slave's coarse set makes, is no period
    port.pps(time=4000)
    port.pps(time=4247)
    assert port.rx_valid and port.counters["timeout"] == 0
    port.pps(time=8247)
    assert not port.rx_valid and port.counters["timeout"] == 1
