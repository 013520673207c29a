// No waivers are needed so far. Add each as -Wno-<name> under a comment giving the reason.
