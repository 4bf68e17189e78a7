# RESET DELAYS
# The resizer has buffered the reset net by now, so the block's constraints are read again with
# the reset's budget added. Every later stage writes it into its SDC.
set ::reset_buffered 1
read_sdc [file join [file dirname [file normalize [info script]]] .. hlsc_lbist.sdc]
