# Overlay for the reset synchronizer and the top, whose rst_n is the raw reset

# The raw reset releases at any time and reaches only the synchronizer's two
# registers. The first may go metastable and is resynchronized by the
# second, whose D input is still 0 when the raw reset releases, so no
# recovery or removal check applies to this port.
set_false_path -from [get_ports rst_n]
