# Pin kinds of the hold reports
proc hold_cell_name {pin} {
  get_property [get_cells -of_objects $pin] ref_name
}

proc hold_end_kind {pin} {
  if {[get_property $pin is_port]} {
    return "output port"
  }
  set name [get_property $pin lib_pin_name]
  if {![string match fake* [hold_cell_name $pin]]} {
    return "flop $name"
  }
  switch -glob -- $name {
    wdata_in* - wmask_in* - wd_in* { return "macro write data" }
    waddr_in* { return "macro write address" }
    raddr_in* - addr_in* { return "macro read address" }
    wen_in - ren_in - we_in - ce_in { return "macro enable" }
  }
  return "macro $name"
}

proc hold_start_kind {pin} {
  if {[get_property $pin is_port]} {
    return "input port"
  }
  if {[string match fake* [hold_cell_name $pin]]} {
    return "macro output"
  }
  return "flop"
}
