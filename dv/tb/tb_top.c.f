dv/model/hk_model.c
dv/model/hk_model_agent.c
dv/model/hk_model_home.c
dv/model/hk_model_maint.c
dv/model/hk_model_io.c
dv/model/hk_model_stash.c
