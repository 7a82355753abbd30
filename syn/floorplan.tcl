# The reset nets are buffered from placement on, so their recovery and removal checks start
# there. The constraints cut them until this point.
unset_path_exceptions -to [all_registers -async_pins]
