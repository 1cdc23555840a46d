# constraints for synthesis, before placement
source [file join [file dirname [info script]] nt_bridge.sdc]
