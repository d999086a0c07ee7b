-Wno-unused-port
-Wno-unused-but-set-net
--suppress-warnings dv/checkers/*.sv
