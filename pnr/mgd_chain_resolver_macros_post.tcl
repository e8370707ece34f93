# Channels of the chain resolver opened again to the cells after macro placement

foreach blockage $::macro_channel_blockages {
  odb::dbBlockage_destroy $blockage
}
puts "channel blockages removed: [llength $::macro_channel_blockages]"
