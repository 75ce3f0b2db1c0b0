# Epoch unit sizes for the proofs: 6-bit tags, 8-instruction epochs, 4 stores, 4 log entries
s/\(localparam int unsigned TagW *=\) *[0-9]*;/\1 6;/
s/\(localparam int unsigned EpochLen *=\) *[0-9]*;/\1 8;/
s/\(localparam int unsigned SbDepth *=\) *[0-9]*;/\1 4;/
s/\(localparam int unsigned LogDepth *=\) *[0-9]*;/\1 4;/
