# Hold margin of the repair after global routing

# Sourced before the global routing step. The repair after clock tree
# synthesis keeps HOLD_SLACK_MARGIN, and the repair after global routing
# leaves every path MW_GRT_HOLD_MARGIN clear instead, to cover what detailed
# routing later moves without the buffer count of a larger margin at clock
# tree synthesis.
set ::env(HOLD_SLACK_MARGIN) $::env(MW_GRT_HOLD_MARGIN)
puts "pnr: hold repair after global routing to $::env(MW_GRT_HOLD_MARGIN) ps above zero"
