# Macro floorplan of Rottnest-NVMe

# Place the tracker's register file
# Its M4 pins end 24 nm short of its own M4 power straps. A via dropped on a pin
# from an M5 track that crosses the pin reaches past the pin's inner end, and the
# router leaves spacing faults there that it cannot repair. At this x no M3 or
# M5 track crosses a pin within a via's reach of that end. The other macros
# cover their pins with obstruction and are left to the placer.
place_macro -macro_name u_tracker.u_table.g_128x64.u_macro -location {133.176 52.968} -orientation MX -exact
