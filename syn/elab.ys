# Structural checks after read_slang and hierarchy -check

# Lower processes and refuse latches
proc
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr

# Refuse loops, undriven and multiply driven nets across the whole hierarchy
flatten
opt_clean
check -assert
