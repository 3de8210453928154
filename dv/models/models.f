-f dv/models/spad_models.f
-f dv/models/acc_models.f
