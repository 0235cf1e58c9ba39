// Build M: four channels, one sample per clock each
-GBUILD=1
-F prt_w.f
