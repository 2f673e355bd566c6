-GNUM_LINES=8
-GNUM_FEEDS=4
-GNUM_ENGINES=4
-GSTORE_KIB=256
-GSTORE_BANKS=4
-f rtl/pfh.f
-f dv/models/pfh_models.f
