-F ../tb/tb.f
encoders/gob_encoders_chk.sv
encoders/gob_encoders_bind.sv
level_rmw/gob_level_rmw_chk.sv
level_rmw/gob_level_rmw_bind.sv
no_loss_order/gob_no_loss_order_chk.sv
no_loss_order/gob_no_loss_order_bind.sv
