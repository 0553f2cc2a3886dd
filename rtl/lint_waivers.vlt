`verilator_config

// The droop event log that reads these crossing fields is not built yet
lint_off -rule UNUSEDSIGNAL -file "*rtl/lat_pmc.sv" -match "*drp_evt_*"
