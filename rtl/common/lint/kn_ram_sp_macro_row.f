-GWIDTH=39
-GDEPTH=1500
-F ../common_synth.f
-F ../sim/fakeram_sim.f
