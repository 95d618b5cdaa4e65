-F ../akm_fabric.f
-GScheme=1
