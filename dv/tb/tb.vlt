// Testbench conversion settings
`verilator_config

// Split the switch's stage array into one variable per stage. Verilator otherwise finds a loop through the
// array and evaluates the codec's switches in its iterated region, which costs about a tenth of a reduced
// test's run time. The logic and its coverage points stay the same.
split_var -module "lk_ols_switch" -var "step_data"
