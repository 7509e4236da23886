-GN=64
-F ../common.f
