-GWIDTH=80
-GDEPTH=200
-F ../common_synth.f
-F ../sim/fakeram_sim.f
