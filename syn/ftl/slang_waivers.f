-Wno-unused-port
-Wno-unused-but-set-net
--suppress-warnings dv/ftl/checkers/*.sv
