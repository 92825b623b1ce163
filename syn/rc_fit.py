# Fit of per-layer wire RC to the OpenRCX parasitics of routed layouts:
# openroad -python syn/rc_fit.py RESULTS_DIR...
# Each folder must hold 6_final.odb and 6_final.spef of one flow run.
import os
import sys

import numpy
import odb

ROUTING = ["Metal1", "Metal2", "Metal3", "Metal4", "Metal5"]
CUTS = ["Via1", "Via2", "Via3", "Via4"]

# platform estimate, kohm and pF per um, kohm per cut
PLATFORM_R = [8.54576e-03, 2.53519e-03, 1.54329e-03, 6.31424e-04, 6.84051e-04]
PLATFORM_C = [1e-10, 1.69121e-04, 1.82832e-04, 1.66454e-04, 8.57431e-05]
PLATFORM_VIA = [2.0e-3] * 4
PLATFORM_WIRE = {"clock": (2.48603e-03, 1.44812e-04), "signal": (2.07259e-03, 1.73072e-04)}


def read_spef(path):
    """Total capacitance (pF) and sum of resistors (kohm) of every net."""
    names = {}
    nets = {}
    scale = {"r": 1.0, "c": 1.0}
    net = None
    section = None
    with open(path) as spef:
        for line in spef:
            words = line.split()
            if not words:
                continue
            key = words[0]
            if key == "*R_UNIT":
                scale["r"] = float(words[1]) * {"OHM": 1e-3, "KOHM": 1.0}[words[2]]
            elif key == "*C_UNIT":
                scale["c"] = float(words[1]) * {"FF": 1e-3, "PF": 1.0}[words[2]]
            elif key == "*NAME_MAP":
                section = "map"
            elif section == "map" and key[1:].isdigit():
                names[key] = words[1]
            elif key == "*D_NET":
                name = names.get(words[1], words[1]).replace("\\", "")
                net = nets[name] = [float(words[2]) * scale["c"], 0.0]
                section = None
            elif key == "*RES":
                section = "res"
            elif key.startswith("*"):
                section = None
            elif section == "res" and len(words) == 4:
                net[1] += float(words[3]) * scale["r"]
    return nets


def wire_lengths(net, units):
    """Routed length per layer in um and cuts per via layer."""
    lengths = dict.fromkeys(ROUTING + CUTS, 0.0)
    paths = odb.dbWirePathItr()
    paths.begin(net.getWire())
    path = odb.dbWirePath()
    shape = odb.dbWirePathShape()
    while paths.getNextPath(path):
        while paths.getNextShape(shape):
            box = shape.shape
            if box.isVia():
                via = box.getTechVia() if box.getTechVia() else box.getVia()
                for layer in via.getBoxes():
                    name = layer.getTechLayer().getName()
                    if name in CUTS:
                        lengths[name] += 1
                continue
            name = box.getTechLayer().getName()
            if name in lengths:
                dx, dy = box.getDX(), box.getDY()
                lengths[name] += (max(dx, dy) - min(dx, dy)) / units
    return lengths


rows = {"clock": [], "signal": []}
for results in sys.argv[1:]:
    database = odb.dbDatabase.create()
    odb.read_db(database, os.path.join(results, "6_final.odb"))
    block = database.getChip().getBlock()
    units = block.getDbUnitsPerMicron()
    parasitics = read_spef(os.path.join(results, "6_final.spef"))
    for net in block.getNets():
        kind = {"CLOCK": "clock", "SIGNAL": "signal"}.get(net.getSigType())
        if kind is None or net.getWire() is None:
            continue
        name = net.getName().replace("\\", "")
        if name not in parasitics:
            continue
        lengths = wire_lengths(net, units)
        rows[kind].append([lengths[key] for key in ROUTING + CUTS] + parasitics[name])
    count = len(rows["clock"]) + len(rows["signal"])
    if count == 0:
        sys.exit(f"rc_fit.py: no routed net of {results} found in its SPEF")
    print(f"{results}: {len(rows['clock'])} clock and {len(rows['signal'])} signal nets")

layers = len(ROUTING)
table = numpy.array(rows["clock"] + rows["signal"])
wire, cuts = table[:, :layers], table[:, layers:layers + len(CUTS)]
cap, res = table[:, -2], table[:, -1]

# least squares, resistance over wires and cuts, capacitance over wires
r_fit = numpy.linalg.lstsq(numpy.hstack([wire, cuts]), res, rcond=None)[0]
c_fit = numpy.linalg.lstsq(wire, cap, rcond=None)[0]

print(f"{'layer':8} {'length_um':>12} {'r_fit':>11} {'r_platform':>11} {'c_fit':>11} {'c_platform':>11}")
for index, name in enumerate(ROUTING):
    print(f"{name:8} {wire[:, index].sum():12.0f} {r_fit[index]:11.4e} {PLATFORM_R[index]:11.4e}"
          f" {c_fit[index]:11.4e} {PLATFORM_C[index]:11.4e}")
for index, name in enumerate(CUTS):
    print(f"{name:8} {cuts[:, index].sum():12.0f} {r_fit[layers + index]:11.4e} {PLATFORM_VIA[index]:11.4e}")

# error of the fit per net, capacitance on nets longer than 200 um
r_error = numpy.abs(numpy.hstack([wire, cuts]) @ r_fit - res) / res
long_nets = wire.sum(axis=1) > 200
c_error = numpy.abs(wire[long_nets] @ c_fit - cap[long_nets]) / cap[long_nets]
print(f"resistance error per net: median {numpy.median(r_error):.4f}, 99th percentile"
      f" {numpy.percentile(r_error, 99):.4f}")
print(f"capacitance error on {long_nets.sum()} nets over 200 um: median {numpy.median(c_error):.3f}")

# totals of each net class: extraction, platform estimate, fitted estimate
for kind in ("clock", "signal"):
    part = numpy.array(rows[kind])
    if len(part) == 0:
        continue
    w, v = part[:, :layers], part[:, layers:layers + len(CUTS)]
    r_platform = w @ PLATFORM_R + v @ PLATFORM_VIA
    c_platform = w @ PLATFORM_C
    r_fitted = w @ r_fit[:layers] + v @ r_fit[layers:]
    c_fitted = w @ c_fit
    total = w.sum()
    print(f"{kind}: {len(part)} nets, {total:.0f} um, extracted R {part[:, -1].sum():.1f} kohm"
          f" C {part[:, -2].sum():.2f} pF, platform layers R {r_platform.sum():.1f} C {c_platform.sum():.2f},"
          f" fitted R {r_fitted.sum():.1f} C {c_fitted.sum():.2f},"
          f" per um extracted R {part[:, -1].sum() / total:.4e} C {part[:, -2].sum() / total:.4e}"
          f" platform wire R {PLATFORM_WIRE[kind][0]:.4e} C {PLATFORM_WIRE[kind][1]:.4e}")
