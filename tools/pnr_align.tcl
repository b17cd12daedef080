# Hook of the flow: the port clock follows the clock's arrival at the registers
align_virtual_clocks -follow
