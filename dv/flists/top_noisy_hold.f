-f dv/flists/top.f
