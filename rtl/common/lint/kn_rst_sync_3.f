-GSTAGES=3
-F ../common.f
