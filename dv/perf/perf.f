dv/perf/jm_perf_mon.sv
dv/perf/jm_perf_bind.sv
