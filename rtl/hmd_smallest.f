// Hamadan-MIMO smallest build: 16 antennas, 2 layers
-GNUM_ANT=16
-GNUM_LAYERS=2
-f rtl/hmd.f
