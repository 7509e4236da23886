-GWIDTH=512
-GDEPTH=64
-F ../common_synth.f
-F ../sim/fakeram_sim.f
