-GNUM_LINES=2
-GNUM_FEEDS=1
-GNUM_ENGINES=1
-GSTORE_KIB=32
-GSTORE_BANKS=2
-f rtl/pfh.f
-f dv/models/pfh_models.f
