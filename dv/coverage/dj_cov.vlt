`verilator_config
coverage_off -file "dv/tb/*"
coverage_off -file "dv/formal/*"

// line coverage makes the shifter stage arrays look like one combinational loop (UNOPTFLAT)
split_var -module "dj_shift" -var "down"
split_var -module "dj_shift" -var "up"

// monitor state starts from its declared value
lint_off -rule PROCASSINIT -file "dv/coverage/*"
