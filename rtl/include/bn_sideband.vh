// configuration broadcast: register stages from the controller's command register to every tile
localparam BC_STAGES = 2;

// drain reduction: register stages from the tile flags to the controller
localparam RD_STAGES = 2;

// traversal and error pulses: register stages from the tile to the controller
localparam EV_STAGES = 2;

// drain sweep window in cycles, counted from the clear reaching the tiles
localparam SWEEP_WINDOW = 8;
