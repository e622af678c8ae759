-f dv/gate/chain_tb.f
-f rtl/macro_models.f
