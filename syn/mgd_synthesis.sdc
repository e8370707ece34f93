# Synthesis only, read after mgd.sdc and never by layout

# The reset net has no buffers before placement, so its clear pins would
# show a slew that layout never leaves. Synthesis times the data pins alone,
# and layout times recovery and removal against the reset budget.
set_false_path -to [all_registers -async_pins]
