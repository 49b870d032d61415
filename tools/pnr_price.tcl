# Price of speed in the timing repair

# Set the price in the design, so that every later step keeps it
if {[info exists ::env(PNR_AREA_PER_PERIOD)] && $::env(PNR_AREA_PER_PERIOD) ne ""} {
  puts "pnr_price: set_opt_config -area_per_period $::env(PNR_AREA_PER_PERIOD)"
  set_opt_config -area_per_period $::env(PNR_AREA_PER_PERIOD)
}
