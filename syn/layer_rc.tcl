# Wire and via RC for the flow's parasitic estimates, in kohm and pF per um
# Metal2 to Metal5 and Via1 to Via4 come from syn/rc_fit.py on the routed dmtd
# layout. Metal1 and the top metals carry no signal routing and keep the
# platform's values.
set_layer_rc -layer Metal1 -resistance 8.54576E-03 -capacitance 1e-10
set_layer_rc -layer Metal2 -resistance 4.41E-04 -capacitance 1.37E-04
set_layer_rc -layer Metal3 -resistance 4.43E-04 -capacitance 1.58E-04
set_layer_rc -layer Metal4 -resistance 4.37E-04 -capacitance 1.13E-04
set_layer_rc -layer Metal5 -resistance 4.41E-04 -capacitance 1.08E-04

set_layer_rc -via Via1 -resistance 2.0E-2
set_layer_rc -via Via2 -resistance 2.0E-2
set_layer_rc -via Via3 -resistance 2.0E-2
set_layer_rc -via Via4 -resistance 2.0E-2
set_layer_rc -via TopVia1 -resistance 0.4E-3
set_layer_rc -via TopVia2 -resistance 0.22E-3

# Placement estimates see Steiner trees without vias. A resistance of
# 0.75 ohm/um, above the wire's 0.44, puts the estimated clock latency of
# host_rx and dmtd within 40 ps of the routed one.
set_wire_rc -signal -resistance 7.5E-04 -capacitance 1.5E-04
set_wire_rc -clock -resistance 7.5E-04 -capacitance 1.3E-04
