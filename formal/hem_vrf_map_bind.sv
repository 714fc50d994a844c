// Binds the VRF map's proof checker into it for simulation.
bind hem_vrf_map hem_vrf_map_check #(.CFG(CFG)) u_vrf_map_check (.*);
