-f dv/unit/mshr/files.f
