-GWIDTH=100
-GDEPTH=1024
-F ../common_synth.f
-F ../sim/fakeram_sim.f
