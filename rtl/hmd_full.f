// Hamadan-MIMO full-size build: 64 antennas, 16 layers
-GNUM_ANT=64
-GNUM_LAYERS=16
-f rtl/hmd.f
