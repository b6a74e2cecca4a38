// Hamadan-MIMO reduced build for layout: 16 antennas, 4 layers
-GNUM_ANT=16
-GNUM_LAYERS=4
-f rtl/hmd.f
